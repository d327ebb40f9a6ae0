// Bank background port arbiter

module sng_bg_arb
  import sng_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 4
) (
    input logic    clk,
    input logic    rst_n,
    sng_bg_if.bank regs,
    sng_bg_if.bank nav,
    sng_bg_if.host bank
);

  // Grants alternate between the register block and the publisher. The bank answers every request once
  // and in order, so a queue of requester numbers steers the responses.
  localparam int unsigned PTR_W = (RSP_DEPTH > 1) ? $clog2(RSP_DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(RSP_DEPTH + 1);

  typedef enum logic {
    CLIENT_REGS = 1'b0,
    CLIENT_NAV  = 1'b1
  } client_e;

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

  // Pick the other requester when both ask
  always_comb begin
    if (regs.req_valid && nav.req_valid) begin
      pick = (last_q == CLIENT_REGS) ? CLIENT_NAV : CLIENT_REGS;
    end else if (nav.req_valid) begin
      pick = CLIENT_NAV;
    end else begin
      pick = CLIENT_REGS;
    end
  end

  // Keep a waiting request on the bank until it is taken, and take none while in reset
  assign sel  = hold_q ? hold_sel_q : pick;
  assign room = owner_count_q < COUNT_W'(RSP_DEPTH);

  always_comb begin
    if (sel == CLIENT_NAV) begin
      bank.req_valid = active_q && room && nav.req_valid;
      bank.req       = nav.req;
    end else begin
      bank.req_valid = active_q && room && regs.req_valid;
      bank.req       = regs.req;
    end
  end

  assign grant = bank.req_valid && bank.req_ready;

  assign regs.req_ready = grant && (sel == CLIENT_REGS);
  assign nav.req_ready = grant && (sel == CLIENT_NAV);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q     <= CLIENT_NAV;
      active_q   <= 1'b0;
      hold_q     <= 1'b0;
      hold_sel_q <= CLIENT_REGS;
    end else begin
      active_q   <= 1'b1;
      hold_q     <= bank.req_valid && !bank.req_ready;
      hold_sel_q <= sel;
      if (grant) begin
        last_q <= sel;
      end
    end
  end

  // Queue the owner of every request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_wr_q    <= '0;
      owner_rd_q    <= '0;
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
  assign owner          = owner_q[owner_rd_q];
  assign regs.rsp_valid = bank.rsp_valid && (owner == CLIENT_REGS);
  assign nav.rsp_valid  = bank.rsp_valid && (owner == CLIENT_NAV);
  assign regs.rsp       = bank.rsp;
  assign nav.rsp        = bank.rsp;

endmodule
