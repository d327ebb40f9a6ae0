// NAV publisher checks

module sng_nav_pub_chk
  import sng_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                present,
    input logic                issued,
    input logic [BASKET_W-1:0] issue_basket,
    input logic [ GROUP_W-1:0] issue_group,
    input logic [   BANKS-1:0] rsp_valid,
    input logic [         3:0] inflight,
    input logic [         3:0] window,
    input logic [   NAV_W-1:0] m_nav_tdata,
    input logic [BASKET_W-1:0] m_nav_basket,
    input logic                m_nav_tvalid,
    input logic                m_nav_tready
);

  logic [   BANKS-1:0][3:0] reading_q;
  logic [BASKET_W-1:0]      next_basket_q;
  logic [  BANK_W-1:0]      issue_bank;
  logic [   BANKS-1:0]      busy;

  assign issue_bank = basket_bank(issue_basket);

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      busy[bank] = reading_q[bank] != '0;
    end
  end

  // Count reads in flight by bank and track the next basket due out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= '0;
      next_basket_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        reading_q[bank] <= reading_q[bank] + 4'(issued && (issue_bank == BANK_W'(bank))) - 4'(rsp_valid[bank]);
      end
      if (m_nav_tvalid && m_nav_tready) begin
        next_basket_q <= next_basket_q + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A read stays on its bank until taken
  a_read_hold :
  assert property (present && !issued |=> present && $stable(issue_basket) && $stable(issue_group));

  // A basket's first read finds its bank idle, and responses come only to reads
  a_first_read_idle :
  assert property (issued && (issue_group == '0) |-> reading_q[issue_bank] == '0);
  a_rsp_read :
  assert property ((rsp_valid & ~busy) == '0);
  a_window :
  assert property (inflight <= window);

  // Messages hold until taken and leave in basket order
  a_out_hold :
  assert property (m_nav_tvalid && !m_nav_tready |=> m_nav_tvalid && $stable(m_nav_tdata));
  a_out_order :
  assert property (m_nav_tvalid |-> m_nav_basket == next_basket_q);

  // No message from the first cycle of a reset
  a_no_valid_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_nav_tvalid);

endmodule

bind sng_nav_pub sng_nav_pub_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .present     (present_q),
    .issued      (issued),
    .issue_basket(issue_q),
    .issue_group (issue_group_q),
    .rsp_valid   (rsp_valid),
    .inflight    (4'(inflight_q)),
    .window      (4'(WINDOW)),
    .m_nav_tdata (m_nav_tdata),
    .m_nav_basket(out_msg_q.basket),
    .m_nav_tvalid(m_nav_tvalid),
    .m_nav_tready(m_nav_tready)
);
