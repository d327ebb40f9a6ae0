// Register block test harness

module sng_regs_harness
  import sng_pkg::*;
  import sng_regs_pkg::*;
#(
  parameter bit NAV_PUB_EN = 1'b1,
  parameter bit SHADOW_EN  = 1'b1
) (
  input logic clk,
  input logic rst_n,

  input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
  input  logic [           2:0] s_axil_awprot,
  input  logic                  s_axil_awvalid,
  output logic                  s_axil_awready,
  input  logic [REG_DATA_W-1:0] s_axil_wdata,
  input  logic [REG_STRB_W-1:0] s_axil_wstrb,
  input  logic                  s_axil_wvalid,
  output logic                  s_axil_wready,
  output logic [           1:0] s_axil_bresp,
  output logic                  s_axil_bvalid,
  input  logic                  s_axil_bready,
  input  logic [REG_ADDR_W-1:0] s_axil_araddr,
  input  logic [           2:0] s_axil_arprot,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  output logic [REG_DATA_W-1:0] s_axil_rdata,
  output logic [           1:0] s_axil_rresp,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,

  output logic [$bits(cfg_t)-1:0] cfg_bits,

  output logic [                  HOST_PORTS-1:0] host_req_valid,
  output logic [HOST_PORTS*$bits(host_req_t)-1:0] host_req_bits,
  input  logic [                  HOST_PORTS-1:0] host_req_ready,
  input  logic [                  HOST_PORTS-1:0] host_rsp_valid,
  input  logic [HOST_PORTS*$bits(host_rsp_t)-1:0] host_rsp_bits,

  output logic                       bg_req_valid,
  output logic [$bits(bg_req_t)-1:0] bg_req_bits,
  output logic [         BANK_W-1:0] bg_bank,
  input  logic                       bg_req_ready,
  input  logic                       bg_rsp_valid,
  input  logic [$bits(bg_rsp_t)-1:0] bg_rsp_bits,

  input logic [ LANES*EV_PARSE_COUNT-1:0] parse_events,
  input logic [ LANES*EV_TRACK_COUNT-1:0] track_events,
  input logic [SLICES*EV_SLICE_COUNT-1:0] slice_events,
  input logic [         EV_OUT_COUNT-1:0] out_events,
  input logic [       EV_SCRUB_COUNT-1:0] scrub_events,

  input  logic init_done,
  input  logic swap_active,
  input  logic [$bits(sng_scrub_pkg::scrub_status_t)-1:0] scrub_status,
  output logic irq,

  output logic                         note_valid,
  output logic [$bits(host_req_t)-1:0] note_cmd,
  output logic                         note_busy,
  input  logic                         note_hold,

  input  logic [ECC_UNITS*ECC_REPORTS*$bits(ecc_report_t)-1:0] ecc_report_bits,
  output logic                                                ecc_inhibit,
  output logic                                                ecc_rebuild_all,

  output logic build_nav_pub,
  output logic build_shadow
);

  localparam int unsigned REQ_W = $bits(host_req_t);
  localparam int unsigned RSP_W = $bits(host_rsp_t);

  cfg_t cfg;

  sng_host_if lookup_host[SLICES] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_host_if leg_host[SLICES] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_host_if fanout_host[SLICES] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_host_if resolver_host (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_host_if scrub_host (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_host_if tracker_host (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_bg_if basket_bg (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_table_note_if table_note (
    .clk  (clk),
    .rst_n(rst_n)
  );

  sng_ecc_if ecc[ECC_UNITS] (
    .clk  (clk),
    .rst_n(rst_n)
  );
  sng_ecc_ctl_if ecc_ctl (
    .clk  (clk),
    .rst_n(rst_n)
  );

  localparam int unsigned UNIT_REPORT_W = ECC_REPORTS * $bits(ecc_report_t);

  for (genvar unit = 0; unit < ECC_UNITS; unit++) begin : g_ecc
    assign ecc[unit].report = ecc_report_bits[unit*UNIT_REPORT_W+:UNIT_REPORT_W];
  end

  assign ecc_inhibit = ecc_ctl.inhibit;
  assign ecc_rebuild_all = ecc_ctl.rebuild_all;

  sng_regs #(
    .NAV_PUB_EN(NAV_PUB_EN),
    .SHADOW_EN (SHADOW_EN)
  ) u_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .cfg           (cfg),
    .lookup_host   (lookup_host),
    .leg_host      (leg_host),
    .fanout_host   (fanout_host),
    .resolver_host (resolver_host),
    .scrub_host    (scrub_host),
    .tracker_host  (tracker_host),
    .basket_bg     (basket_bg),
    .basket_bg_bank(bg_bank),
    .table_note    (table_note),
    .parse_events  (parse_events),
    .track_events  (track_events),
    .slice_events  (slice_events),
    .out_events    (out_events),
    .scrub_events  (scrub_events),
    .init_done     (init_done),
    .swap_active   (swap_active),
    .scrub_status  (sng_scrub_pkg::scrub_status_t'(scrub_status)),
    .ecc           (ecc),
    .ecc_ctl       (ecc_ctl),
    .irq           (irq)
  );

  assign note_valid = table_note.cmd_valid;
  assign note_cmd   = table_note.cmd;
  assign note_busy  = table_note.busy;
  assign table_note.hold = note_hold;

  assign cfg_bits = cfg;
  assign build_nav_pub = NAV_PUB_EN;
  assign build_shadow = SHADOW_EN;

  // Flatten the unit ports
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign host_req_valid[HP_LOOKUP+slice] = lookup_host[slice].req_valid;
    assign host_req_bits[(HP_LOOKUP+slice)*REQ_W+:REQ_W] = lookup_host[slice].req;
    assign lookup_host[slice].req_ready = host_req_ready[HP_LOOKUP+slice];
    assign lookup_host[slice].rsp_valid = host_rsp_valid[HP_LOOKUP+slice];
    assign lookup_host[slice].rsp = host_rsp_bits[(HP_LOOKUP+slice)*RSP_W+:RSP_W];

    assign host_req_valid[HP_LEG+slice] = leg_host[slice].req_valid;
    assign host_req_bits[(HP_LEG+slice)*REQ_W+:REQ_W] = leg_host[slice].req;
    assign leg_host[slice].req_ready = host_req_ready[HP_LEG+slice];
    assign leg_host[slice].rsp_valid = host_rsp_valid[HP_LEG+slice];
    assign leg_host[slice].rsp = host_rsp_bits[(HP_LEG+slice)*RSP_W+:RSP_W];

    assign host_req_valid[HP_FANOUT+slice] = fanout_host[slice].req_valid;
    assign host_req_bits[(HP_FANOUT+slice)*REQ_W+:REQ_W] = fanout_host[slice].req;
    assign fanout_host[slice].req_ready = host_req_ready[HP_FANOUT+slice];
    assign fanout_host[slice].rsp_valid = host_rsp_valid[HP_FANOUT+slice];
    assign fanout_host[slice].rsp = host_rsp_bits[(HP_FANOUT+slice)*RSP_W+:RSP_W];
  end

  assign host_req_valid[HP_RESOLVER] = resolver_host.req_valid;
  assign host_req_bits[HP_RESOLVER*REQ_W+:REQ_W] = resolver_host.req;
  assign resolver_host.req_ready = host_req_ready[HP_RESOLVER];
  assign resolver_host.rsp_valid = host_rsp_valid[HP_RESOLVER];
  assign resolver_host.rsp = host_rsp_bits[HP_RESOLVER*RSP_W+:RSP_W];

  assign host_req_valid[HP_SCRUB] = scrub_host.req_valid;
  assign host_req_bits[HP_SCRUB*REQ_W+:REQ_W] = scrub_host.req;
  assign scrub_host.req_ready = host_req_ready[HP_SCRUB];
  assign scrub_host.rsp_valid = host_rsp_valid[HP_SCRUB];
  assign scrub_host.rsp = host_rsp_bits[HP_SCRUB*RSP_W+:RSP_W];

  assign host_req_valid[HP_TRACKER] = tracker_host.req_valid;
  assign host_req_bits[HP_TRACKER*REQ_W+:REQ_W] = tracker_host.req;
  assign tracker_host.req_ready = host_req_ready[HP_TRACKER];
  assign tracker_host.rsp_valid = host_rsp_valid[HP_TRACKER];
  assign tracker_host.rsp = host_rsp_bits[HP_TRACKER*RSP_W+:RSP_W];

  assign bg_req_valid = basket_bg.req_valid;
  assign bg_req_bits = basket_bg.req;
  assign basket_bg.req_ready = bg_req_ready;
  assign basket_bg.rsp_valid = bg_rsp_valid;
  assign basket_bg.rsp = bg_rsp_bits;

endmodule
