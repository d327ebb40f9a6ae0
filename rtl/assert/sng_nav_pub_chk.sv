// NAV publisher checks

module sng_nav_pub_chk
  import sng_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                present,
    input logic                issued,
    input logic [BASKET_W-1:0] issue_basket,
    input logic [   BANKS-1:0] rsp_valid,
    input logic [         3:0] inflight,
    input logic [         3:0] window,
    input logic [   NAV_W-1:0] m_nav_tdata,
    input logic [BASKET_W-1:0] m_nav_basket,
    input logic                m_nav_tvalid,
    input logic                m_nav_tready
);

  logic [   BANKS-1:0] reading_q;
  logic [BASKET_W-1:0] next_basket_q;

  // Track reads in flight by bank and the next basket due out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= '0;
      next_basket_q <= '0;
    end else begin
      reading_q <= (reading_q & ~rsp_valid) | ({{(BANKS - 1) {1'b0}}, issued} << basket_bank(
          issue_basket
      ));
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
  assert property (present && !issued |=> present && $stable(issue_basket));

  // One read a bank, and responses only to reads
  a_one_read :
  assert property (issued |-> !reading_q[basket_bank(issue_basket)]);
  a_rsp_read :
  assert property ((rsp_valid & ~reading_q) == '0);
  a_window :
  assert property (inflight <= window);

  // Messages hold until taken and leave in basket order
  a_out_hold :
  assert property (m_nav_tvalid && !m_nav_tready |=> m_nav_tvalid && $stable(m_nav_tdata));
  a_out_order :
  assert property (m_nav_tvalid |-> m_nav_basket == next_basket_q);

endmodule

bind sng_nav_pub sng_nav_pub_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .present     (present_q),
    .issued      (issued),
    .issue_basket(issue_q),
    .rsp_valid   (rsp_valid),
    .inflight    (4'(inflight_q)),
    .window      (4'(WINDOW)),
    .m_nav_tdata (m_nav_tdata),
    .m_nav_basket(out_msg_q.basket),
    .m_nav_tvalid(m_nav_tvalid),
    .m_nav_tready(m_nav_tready)
);
