// NAV publisher and background arbiter testbench harness

module sng_nav_pub_harness
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        publish_enable,
    input logic [15:0] publish_interval,

    output logic    [BANKS-1:0] bank_req_valid,
    input  logic    [BANKS-1:0] bank_req_ready,
    output bg_req_t [BANKS-1:0] bank_req,
    input  logic    [BANKS-1:0] bank_rsp_valid,
    input  bg_rsp_t [BANKS-1:0] bank_rsp,

    input  logic    [BANKS-1:0] regs_req_valid,
    output logic    [BANKS-1:0] regs_req_ready,
    input  bg_req_t [BANKS-1:0] regs_req,
    output logic    [BANKS-1:0] regs_rsp_valid,
    output logic    [BANKS-1:0] nav_req_valid,
    output logic    [BANKS-1:0] nav_rsp_valid,

    output logic [NAV_W-1:0] m_nav_tdata,
    output logic             m_nav_tvalid,
    input  logic             m_nav_tready
);

  cfg_t cfg;

  // Set only the publisher fields
  always_comb begin
    cfg = '0;
    cfg.publish_enable = publish_enable;
    cfg.publish_interval = publish_interval;
  end

  sng_bg_if nav_bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if regs_bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bank_bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sng_nav_pub u_nav_pub (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bg          (nav_bg),
      .m_nav_tdata (m_nav_tdata),
      .m_nav_tvalid(m_nav_tvalid),
      .m_nav_tready(m_nav_tready)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Connect the flat ports
    assign regs_bg[bank].req_valid = regs_req_valid[bank];
    assign regs_bg[bank].req = regs_req[bank];
    assign regs_req_ready[bank] = regs_bg[bank].req_ready;
    assign regs_rsp_valid[bank] = regs_bg[bank].rsp_valid;
    assign nav_req_valid[bank] = nav_bg[bank].req_valid;
    assign nav_rsp_valid[bank] = nav_bg[bank].rsp_valid;
    assign bank_req_valid[bank] = bank_bg[bank].req_valid;
    assign bank_req[bank] = bank_bg[bank].req;
    assign bank_bg[bank].req_ready = bank_req_ready[bank];
    assign bank_bg[bank].rsp_valid = bank_rsp_valid[bank];
    assign bank_bg[bank].rsp = bank_rsp[bank];

    sng_bg_arb u_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .regs (regs_bg[bank]),
        .nav  (nav_bg[bank]),
        .bank (bank_bg[bank])
    );
  end

endmodule
