// Background port arbiter checks

module sng_bg_arb_chk
  import sng_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic    [1:0] client_valid,
    input logic    [1:0] client_ready,
    input bg_req_t       regs_req,
    input bg_req_t       nav_req,
    input logic    [1:0] client_rsp_valid,
    input logic          bank_req_valid,
    input logic          bank_req_ready,
    input bg_req_t       bank_req,
    input logic          bank_rsp_valid,
    input logic    [2:0] owner_count,
    input logic    [2:0] depth
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Requesters hold a request until it is taken
  a_regs_hold :
  assert property (client_valid[0] && !client_ready[0] |=> client_valid[0] && $stable(regs_req));
  a_nav_hold :
  assert property (client_valid[1] && !client_ready[1] |=> client_valid[1] && $stable(nav_req));

  // The bank sees a waiting request unchanged
  a_bank_hold :
  assert property (bank_req_valid && !bank_req_ready |=> bank_req_valid && $stable(bank_req));

  // One grant at a time, only to a requester that asks
  a_one_grant :
  assert property ($onehot0(client_ready));
  a_grant_asked :
  assert property ((client_ready & ~client_valid) == '0);
  a_grant_taken :
  assert property (|client_ready == (bank_req_valid && bank_req_ready));

  // Every response has one owner
  a_rsp_owned :
  assert property (bank_rsp_valid |-> (owner_count != '0) && $onehot(client_rsp_valid));
  a_rsp_only :
  assert property (!bank_rsp_valid |-> (client_rsp_valid == '0));
  a_owner_bound :
  assert property (owner_count <= depth);

endmodule

bind sng_bg_arb sng_bg_arb_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .client_valid    ({nav.req_valid, regs.req_valid}),
    .client_ready    ({nav.req_ready, regs.req_ready}),
    .regs_req        (regs.req),
    .nav_req         (nav.req),
    .client_rsp_valid({nav.rsp_valid, regs.rsp_valid}),
    .bank_req_valid  (bank.req_valid),
    .bank_req_ready  (bank.req_ready),
    .bank_req        (bank.req),
    .bank_rsp_valid  (bank.rsp_valid),
    .owner_count     (3'(owner_count_q)),
    .depth           (3'(RSP_DEPTH))
);
