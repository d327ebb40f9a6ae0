// Bank background port arbiter

module sng_bg_arb
  import sng_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 4
) (
    input logic    clk,
    input logic    rst_n,
    sng_bg_if.bank regs,
    sng_bg_if.bank scrub,
    sng_bg_if.bank nav,
    sng_bg_if.host bank
);

  // Grants rotate register block, scrubber, publisher, starting after the last one granted. The bank
  // answers every request once and in order, so a queue of requester numbers steers the responses.
  localparam int unsigned CLIENTS = 3;
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned PTR_W = (RSP_DEPTH > 1) ? $clog2(RSP_DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(RSP_DEPTH + 1);

  typedef enum logic [CLIENT_W-1:0] {
    CLIENT_REGS  = 2'd0,
    CLIENT_SCRUB = 2'd1,
    CLIENT_NAV   = 2'd2
  } client_e;

  logic    [  CLIENTS-1:0] want;
  client_e                 pick;
  client_e                 sel;
  client_e                 last_q;
  logic                    hold_q;
  logic                    active_q;
  client_e                 hold_sel_q;
  logic                    room;
  logic                    grant;

  client_e [RSP_DEPTH-1:0] owner_q;
  logic    [    PTR_W-1:0] owner_wr_q;
  logic    [    PTR_W-1:0] owner_rd_q;
  logic    [  COUNT_W-1:0] owner_count_q;
  client_e                 owner;

  assign want = {nav.req_valid, scrub.req_valid, regs.req_valid};

  // Pick the first requester after the last grant
  always_comb begin
    unique case (last_q)
      CLIENT_REGS: begin
        if (want[CLIENT_SCRUB]) pick = CLIENT_SCRUB;
        else if (want[CLIENT_NAV]) pick = CLIENT_NAV;
        else pick = CLIENT_REGS;
      end
      CLIENT_SCRUB: begin
        if (want[CLIENT_NAV]) pick = CLIENT_NAV;
        else if (want[CLIENT_REGS]) pick = CLIENT_REGS;
        else pick = CLIENT_SCRUB;
      end
      default: begin
        if (want[CLIENT_REGS]) pick = CLIENT_REGS;
        else if (want[CLIENT_SCRUB]) pick = CLIENT_SCRUB;
        else pick = CLIENT_NAV;
      end
    endcase
  end

  // Keep a waiting request on the bank until it is taken, and take none while in reset
  assign sel  = hold_q ? hold_sel_q : pick;
  assign room = owner_count_q < COUNT_W'(RSP_DEPTH);
  always_comb begin
    unique case (sel)
      CLIENT_REGS: begin
        bank.req_valid = active_q && room && want[CLIENT_REGS];
        bank.req = regs.req;
      end
      CLIENT_SCRUB: begin
        bank.req_valid = active_q && room && want[CLIENT_SCRUB];
        bank.req = scrub.req;
      end
      default: begin
        bank.req_valid = active_q && room && want[CLIENT_NAV];
        bank.req = nav.req;
      end
    endcase
  end
  assign grant = bank.req_valid && bank.req_ready;

  assign regs.req_ready = grant && (sel == CLIENT_REGS);
  assign scrub.req_ready = grant && (sel == CLIENT_SCRUB);
  assign nav.req_ready = grant && (sel == CLIENT_NAV);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= CLIENT_NAV;
      active_q <= 1'b0;
      hold_q <= 1'b0;
      hold_sel_q <= CLIENT_REGS;
    end else begin
      active_q <= 1'b1;
      hold_q <= bank.req_valid && !bank.req_ready;
      hold_sel_q <= sel;
      if (grant) begin
        last_q <= sel;
      end
    end
  end

  // Queue the owner of every request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_wr_q <= '0;
      owner_rd_q <= '0;
      owner_count_q <= '0;
    end else begin
      if (grant) begin
        owner_wr_q <= (owner_wr_q == PTR_W'(RSP_DEPTH - 1)) ? '0 : owner_wr_q + 1'b1;
      end
      if (bank.rsp_valid) begin
        owner_rd_q <= (owner_rd_q == PTR_W'(RSP_DEPTH - 1)) ? '0 : owner_rd_q + 1'b1;
      end
      owner_count_q <= owner_count_q + COUNT_W'(grant) - COUNT_W'(bank.rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      owner_q[owner_wr_q] <= sel;
    end
  end

  // Return each response to its requester
  assign owner = owner_q[owner_rd_q];
  assign regs.rsp_valid = bank.rsp_valid && (owner == CLIENT_REGS);
  assign scrub.rsp_valid = bank.rsp_valid && (owner == CLIENT_SCRUB);
  assign nav.rsp_valid = bank.rsp_valid && (owner == CLIENT_NAV);
  assign regs.rsp = bank.rsp;
  assign scrub.rsp = bank.rsp;
  assign nav.rsp = bank.rsp;

endmodule
