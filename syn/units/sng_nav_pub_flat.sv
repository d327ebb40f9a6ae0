// NAV publisher with flat bank ports

module sng_nav_pub_flat
  import sng_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  cfg_t                cfg,
    output logic    [BANKS-1:0] bg_req_valid,
    output bg_req_t [BANKS-1:0] bg_req,
    input  logic    [BANKS-1:0] bg_req_ready,
    input  logic    [BANKS-1:0] bg_rsp_valid,
    input  bg_rsp_t [BANKS-1:0] bg_rsp,
    output logic    [NAV_W-1:0] m_nav_tdata,
    output logic                m_nav_tvalid,
    input  logic                m_nav_tready
);

  sng_bg_if bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bg_req_valid[bank] = bg[bank].req_valid;
    assign bg_req[bank]       = bg[bank].req;
    assign bg[bank].req_ready = bg_req_ready[bank];
    assign bg[bank].rsp_valid = bg_rsp_valid[bank];
    assign bg[bank].rsp       = bg_rsp[bank];
  end

  sng_nav_pub u_nav_pub (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bg          (bg),
      .m_nav_tdata (m_nav_tdata),
      .m_nav_tvalid(m_nav_tvalid),
      .m_nav_tready(m_nav_tready)
  );

endmodule
