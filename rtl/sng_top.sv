// Sunangelo-INAV top level

module sng_top
  import sng_pkg::*;
#(
    parameter bit NAV_PUB_EN = 1'b1,
    parameter bit SHADOW_EN  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Market-data lanes
    input  logic [     AXIS_W-1:0] s0_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] s0_axis_tkeep,
    input  logic                   s0_axis_tlast,
    input  logic                   s0_axis_tuser,
    input  logic                   s0_axis_tvalid,
    output logic                   s0_axis_tready,
    input  logic [     AXIS_W-1:0] s1_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] s1_axis_tkeep,
    input  logic                   s1_axis_tlast,
    input  logic                   s1_axis_tuser,
    input  logic                   s1_axis_tvalid,
    output logic                   s1_axis_tready,
    input  logic [     AXIS_W-1:0] s2_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] s2_axis_tkeep,
    input  logic                   s2_axis_tlast,
    input  logic                   s2_axis_tuser,
    input  logic                   s2_axis_tvalid,
    output logic                   s2_axis_tready,
    input  logic [     AXIS_W-1:0] s3_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] s3_axis_tkeep,
    input  logic                   s3_axis_tlast,
    input  logic                   s3_axis_tuser,
    input  logic                   s3_axis_tvalid,
    output logic                   s3_axis_tready,

    // Host registers
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Trigger and verdict stream to order entry
    output logic [TRIG_W-1:0] m_trig_tdata,
    output logic              m_trig_tvalid,
    input  logic              m_trig_tready,

    // NAV publish stream
    output logic [NAV_W-1:0] m_nav_tdata,
    output logic             m_nav_tvalid,
    input  logic             m_nav_tready,

    output logic irq
);

  localparam int unsigned DRAIN_TRACKER = 0;
  localparam int unsigned DRAIN_LOOKUP = 1;
  localparam int unsigned DRAIN_LEG = DRAIN_LOOKUP + SLICES;
  localparam int unsigned DRAIN_FANOUT = DRAIN_LEG + SLICES;
  localparam int unsigned DRAIN_XBAR = DRAIN_FANOUT + SLICES;
  localparam int unsigned DRAIN_BANK = DRAIN_XBAR + 1;
  localparam int unsigned DRAIN_RESOLVER = DRAIN_BANK + BANKS;
  localparam int unsigned DRAIN_SOURCES = DRAIN_RESOLVER + 1;
  localparam logic [DRAIN_SOURCES-1:0] SWEEP_UNITS = {
    {(DRAIN_SOURCES - DRAIN_LEG - SLICES) {1'b0}}, {SLICES{1'b1}}, {DRAIN_LEG{1'b0}}
  };

  cfg_t cfg;

  // Unit interconnect
  sng_stream_if #(
      .T(lane_rec_t)
  ) lane_rec[LANES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(verdict_t)
  ) verdict[LANES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(slice_rec_t)
  ) slice_rec[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(leg_rec_t)
  ) leg_rec[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(walk_t)
  ) walk[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(gap_note_t)
  ) gap_note[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(upd_t)
  ) xbar_in[XBAR_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(upd_t)
  ) bank_upd[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_fix_if bank_fix[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_table_note_if table_note (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(eval_t)
  ) bank_eval[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(trig_msg_t)
  ) verdict_msg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(logic [TAG_W-1:0])
  ) trig_sent (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_track_if frame_link (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain[DRAIN_SOURCES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_wset_if wset (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_leg_read_if leg_read[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_ecc_if ecc[ECC_UNITS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(ecc_gap_t)
  ) ecc_gap[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_ecc_ctl_if ecc_ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Host access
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
  sng_bg_if regs_bg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if regs_bank_bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if nav_bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bank_bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [        BANK_W-1:0]                     regs_bg_bank;
  logic [         LANES-1:0][EV_PARSE_COUNT-1:0] parse_events;
  logic [         LANES-1:0][EV_TRACK_COUNT-1:0] track_events;
  logic [        SLICES-1:0][EV_SLICE_COUNT-1:0] lookup_events;
  logic [        SLICES-1:0][EV_SLICE_COUNT-1:0] leg_events;
  logic [        SLICES-1:0][EV_SLICE_COUNT-1:0] slice_events;
  logic [  EV_OUT_COUNT-1:0]                     out_events;
  logic [EV_SCRUB_COUNT-1:0]                     scrub_events;

  logic                                          tracker_init_done;
  logic [        SLICES-1:0]                     lookup_init_done;
  logic [        SLICES-1:0]                     leg_init_done;
  logic [        SLICES-1:0]                     fanout_init_done;
  logic [         BANKS-1:0]                     bank_init_done;
  logic                                          resolver_init_done;
  logic                                          scrub_init_done;
  logic                                          init_done;

  // Lanes
  logic [         LANES-1:0][        AXIS_W-1:0] lane_tdata;
  logic [         LANES-1:0][   AXIS_KEEP_W-1:0] lane_tkeep;
  logic [         LANES-1:0]                     lane_tlast;
  logic [         LANES-1:0]                     lane_tuser;
  logic [         LANES-1:0]                     lane_tvalid;
  logic [         LANES-1:0]                     lane_tready;

  assign lane_tdata = {s3_axis_tdata, s2_axis_tdata, s1_axis_tdata, s0_axis_tdata};
  assign lane_tkeep = {s3_axis_tkeep, s2_axis_tkeep, s1_axis_tkeep, s0_axis_tkeep};
  assign lane_tlast = {s3_axis_tlast, s2_axis_tlast, s1_axis_tlast, s0_axis_tlast};
  assign lane_tuser = {s3_axis_tuser, s2_axis_tuser, s1_axis_tuser, s0_axis_tuser};
  assign lane_tvalid = {s3_axis_tvalid, s2_axis_tvalid, s1_axis_tvalid, s0_axis_tvalid};
  assign s0_axis_tready = lane_tready[0];
  assign s1_axis_tready = lane_tready[1];
  assign s2_axis_tready = lane_tready[2];
  assign s3_axis_tready = lane_tready[3];

  // Admit traffic only once every unit has finished its init sweep. The units' flags are registered here before
  // they are combined, and the result again, because they cross the whole block to the lanes and the register block.
  localparam int unsigned INIT_UNITS = 3 * SLICES + BANKS + 3;

  logic [INIT_UNITS-1:0] unit_init_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_init_done_q <= '0;
      init_done        <= 1'b0;
    end else begin
      unit_init_done_q <= {
        tracker_init_done,
        lookup_init_done,
        leg_init_done,
        fanout_init_done,
        bank_init_done,
        resolver_init_done,
        scrub_init_done
      };
      init_done <= &unit_init_done_q;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sng_ingress_parser #(
        .LANE(lane)
    ) u_parser (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (cfg),
        .enable       (init_done),
        .s_axis_tdata (lane_tdata[lane]),
        .s_axis_tkeep (lane_tkeep[lane]),
        .s_axis_tlast (lane_tlast[lane]),
        .s_axis_tuser (lane_tuser[lane]),
        .s_axis_tvalid(lane_tvalid[lane]),
        .s_axis_tready(lane_tready[lane]),
        .rec_out      (lane_rec[lane]),
        .verdict      (verdict[lane]),
        .events       (parse_events[lane])
    );
  end

  // Front end
  sng_ab_tracker u_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .ctl        (ctl),
      .lane_in    (lane_rec),
      .verdict    (verdict),
      .slice_out  (slice_rec),
      .gap_note   (gap_note),
      .ecc_gap    (ecc_gap),
      .frames     (frame_link),
      .host       (tracker_host),
      .drain      (drain[DRAIN_TRACKER]),
      .lane_events(track_events),
      .init_done  (tracker_init_done)
  );

  sng_frame_ctl #(
      .DRAIN_SOURCES(DRAIN_SOURCES),
      .SWEEP_UNITS  (SWEEP_UNITS)
  ) u_frame_ctl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl),
      .drain      (drain),
      .verdict    (verdict),
      .frames     (frame_link),
      .verdict_msg(verdict_msg),
      .trig_sent  (trig_sent),
      .ecc_ctl    (ecc_ctl)
  );

  // Pricing slices
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    sng_symbol_lookup u_lookup (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg),
        .rec_in   (slice_rec[slice]),
        .rec_out  (leg_rec[slice]),
        .host     (lookup_host[slice]),
        .drain    (drain[DRAIN_LOOKUP+slice]),
        .ecc      (ecc[EU_LOOKUP+slice]),
        .events   (lookup_events[slice]),
        .init_done(lookup_init_done[slice])
    );

    sng_leg_state u_leg_state (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg),
        .ctl      (ctl),
        .rec_in   (leg_rec[slice]),
        .walk_out (walk[slice]),
        .gap_in   (gap_note[slice]),
        .host     (leg_host[slice]),
        .scrub    (leg_read[slice]),
        .drain    (drain[DRAIN_LEG+slice]),
        .ecc      (ecc[EU_LEG+slice]),
        .ecc_gap  (ecc_gap[slice]),
        .events   (leg_events[slice]),
        .init_done(leg_init_done[slice])
    );

    sng_fanout #(
        .SHADOW_EN(SHADOW_EN)
    ) u_fanout (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg),
        .ctl      (ctl),
        .walk_in  (walk[slice]),
        .upd_out  (xbar_in[2*slice:2*slice+1]),
        .host     (fanout_host[slice]),
        .wset     (wset),
        .drain    (drain[DRAIN_FANOUT+slice]),
        .ecc      (ecc[EU_FANOUT+slice]),
        .init_done(fanout_init_done[slice])
    );

    assign slice_events[slice] = lookup_events[slice] | leg_events[slice];
  end

  // Fabric
  sng_xbar u_xbar (
      .clk    (clk),
      .rst_n  (rst_n),
      .upd_in (xbar_in),
      .upd_out(bank_upd),
      .drain  (drain[DRAIN_XBAR])
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    sng_bg_arb u_bg_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .regs (regs_bank_bg[bank]),
        .nav  (nav_bg[bank]),
        .bank (bank_bg[bank])
    );

    sng_accum_bank #(
        .BANK(bank)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .ctl      (ctl),
        .upd_in   (bank_upd[bank]),
        .fix      (bank_fix[bank]),
        .bg       (bank_bg[bank]),
        .eval_out (bank_eval[bank]),
        .drain    (drain[DRAIN_BANK+bank]),
        .ecc_ctl  (ecc_ctl),
        .init_done(bank_init_done[bank])
    );

  end

  sng_bg_split u_bg_split (
      .clk     (clk),
      .rst_n   (rst_n),
      .host    (regs_bg),
      .bank_sel(regs_bg_bank),
      .bank    (regs_bank_bg)
  );

  // Decision
  sng_resolver u_resolver (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .ctl          (ctl),
      .eval_in      (bank_eval),
      .verdict_msg  (verdict_msg),
      .trig_sent    (trig_sent),
      .m_trig_tdata (m_trig_tdata),
      .m_trig_tvalid(m_trig_tvalid),
      .m_trig_tready(m_trig_tready),
      .host         (resolver_host),
      .drain        (drain[DRAIN_RESOLVER]),
      .events       (out_events),
      .init_done    (resolver_init_done)
  );

  // NAV publisher
  if (NAV_PUB_EN) begin : g_nav_pub
    sng_nav_pub u_nav_pub (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg         (cfg),
        .bg          (nav_bg),
        .m_nav_tdata (m_nav_tdata),
        .m_nav_tvalid(m_nav_tvalid),
        .m_nav_tready(m_nav_tready)
    );
  end else begin : g_no_nav_pub
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_idle
      assign nav_bg[bank].req_valid = 1'b0;
      assign nav_bg[bank].req = '0;
    end
    assign m_nav_tdata  = '0;
    assign m_nav_tvalid = 1'b0;
  end

  // Scrubber and weight swap
  sng_scrub_pkg::scrub_status_t scrub_status;

  sng_scrubber #(
      .SHADOW_EN(SHADOW_EN)
  ) u_scrubber (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl),
      .fix      (bank_fix),
      .leg      (leg_read),
      .wset     (wset),
      .host     (scrub_host),
      .note     (table_note),
      .ecc      (ecc[EU_SCRUB]),
      .events   (scrub_events),
      .status   (scrub_status),
      .init_done(scrub_init_done)
  );

  // Registers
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
      .basket_bg     (regs_bg),
      .basket_bg_bank(regs_bg_bank),
      .table_note    (table_note),
      .parse_events  (parse_events),
      .track_events  (track_events),
      .slice_events  (slice_events),
      .out_events    (out_events),
      .scrub_events  (scrub_events),
      .init_done     (init_done),
      .swap_active   (wset.swap_active),
      .scrub_status  (scrub_status),
      .ecc           (ecc),
      .ecc_ctl       (ecc_ctl),
      .irq           (irq)
  );

endmodule
