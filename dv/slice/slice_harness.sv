// Leg state and fan-out testbench harness

module slice_harness
  import sng_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] time_prescale,

    // Frame controller side
    input  logic [      2*SLOTS-1:0] slot_state,
    input  logic [      EPOCH_W-1:0] epoch,
    input  logic                     gap_sweep,
    input  logic [SWEEP_TOKEN_W-1:0] sweep_token,
    output logic [       EPOCHS-1:0] leg_busy,
    output logic [       EPOCHS-1:0] fan_busy,
    output logic                     inhibit_valid,
    output logic [      EPOCH_W-1:0] inhibit_epoch,
    output logic                     sweep_done,
    output logic [SWEEP_TOKEN_W-1:0] sweep_done_token,

    // Records and gap notes
    input  logic                         rec_valid,
    input  logic [ $bits(leg_rec_t)-1:0] rec_data,
    output logic                         rec_ready,
    input  logic                         gap_valid,
    input  logic [$bits(gap_note_t)-1:0] gap_data,

    // Walks between the units
    output logic                     walk_valid,
    output logic                     walk_ready,
    output logic [$bits(walk_t)-1:0] walk_data,

    // Updates
    output logic                    upd0_valid,
    input  logic                    upd0_ready,
    output logic [$bits(upd_t)-1:0] upd0_data,
    output logic                    upd1_valid,
    input  logic                    upd1_ready,
    output logic [$bits(upd_t)-1:0] upd1_data,

    // Host windows of both units
    input  logic                         leg_req_valid,
    output logic                         leg_req_ready,
    input  logic [$bits(host_req_t)-1:0] leg_req,
    output logic                         leg_rsp_valid,
    output logic [$bits(host_rsp_t)-1:0] leg_rsp,
    input  logic                         fan_req_valid,
    output logic                         fan_req_ready,
    input  logic [$bits(host_req_t)-1:0] fan_req,
    output logic                         fan_rsp_valid,
    output logic [$bits(host_rsp_t)-1:0] fan_rsp,

    // Scrubber reads
    input  logic                         scrub_pass_open,
    input  logic [           PASS_W-1:0] scrub_pass,
    input  logic                         scrub_req_valid,
    output logic                         scrub_req_ready,
    input  logic [            LEG_W-1:0] scrub_req_leg,
    output logic                         scrub_rsp_valid,
    output logic [$bits(leg_view_t)-1:0] scrub_rsp,

    // Weight sets
    input logic [BASKETS-1:0] set_sel,
    input logic               swap_active,

    // ECC reports and gap requests of leg state
    output logic [ECC_REPORTS*$bits(ecc_report_t)-1:0] ecc_report,
    output logic                                       ecc_gap_valid,
    input  logic                                       ecc_gap_ready,
    output logic [            $bits(ecc_gap_t)-1:0]    ecc_gap_data,

    output logic [EV_SLICE_COUNT-1:0] events,
    output logic                      leg_init_done,
    output logic                      fan_init_done,
    output logic                      shadow_built
);

  cfg_t cfg;

  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(leg_rec_t)
  ) rec_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(walk_t)
  ) walk_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(upd_t)
  ) upd_if[2] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(gap_note_t)
  ) gap_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_host_if leg_host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_host_if fan_host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_leg_read_if scrub_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_wset_if wset_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if leg_drain (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if fan_drain (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign shadow_built = SHADOW_EN;

  // Drive the static configuration
  always_comb begin
    cfg               = '0;
    cfg.time_prescale = time_prescale;
  end

  // Connect the flat ports
  assign ctl.slot_state      = slot_state;
  assign ctl.slot_release    = '0;
  assign ctl.epoch           = epoch;
  assign ctl.drained         = '0;
  assign ctl.inhibit         = 1'b0;
  assign ctl.gap_sweep       = gap_sweep;
  assign ctl.sweep_token     = sweep_token;

  assign rec_if.valid        = rec_valid;
  assign rec_if.data         = rec_data;
  assign rec_ready           = rec_if.ready;
  assign gap_if.valid        = gap_valid;
  assign gap_if.data         = gap_data;

  assign walk_valid          = walk_if.valid;
  assign walk_ready          = walk_if.ready;
  assign walk_data           = walk_if.data;

  assign upd0_valid          = upd_if[0].valid;
  assign upd0_data           = upd_if[0].data;
  assign upd_if[0].ready     = upd0_ready;
  assign upd1_valid          = upd_if[1].valid;
  assign upd1_data           = upd_if[1].data;
  assign upd_if[1].ready     = upd1_ready;

  assign leg_host.req_valid  = leg_req_valid;
  assign leg_host.req        = leg_req;
  assign leg_req_ready       = leg_host.req_ready;
  assign leg_rsp_valid       = leg_host.rsp_valid;
  assign leg_rsp             = leg_host.rsp;
  assign fan_host.req_valid  = fan_req_valid;
  assign fan_host.req        = fan_req;
  assign fan_req_ready       = fan_host.req_ready;
  assign fan_rsp_valid       = fan_host.rsp_valid;
  assign fan_rsp             = fan_host.rsp;

  assign scrub_if.pass_open  = scrub_pass_open;
  assign scrub_if.pass       = scrub_pass;
  assign scrub_if.req_valid  = scrub_req_valid;
  assign scrub_if.req_leg    = scrub_req_leg;
  assign scrub_req_ready     = scrub_if.req_ready;
  assign scrub_rsp_valid     = scrub_if.rsp_valid;
  assign scrub_rsp           = scrub_if.rsp;

  assign wset_if.set_sel     = set_sel;
  assign wset_if.swap_active = swap_active;

  assign leg_busy            = leg_drain.busy;
  assign fan_busy            = fan_drain.busy;
  assign inhibit_valid       = leg_drain.inhibit_valid;
  assign inhibit_epoch       = leg_drain.inhibit_epoch;
  assign sweep_done          = leg_drain.sweep_done;
  assign sweep_done_token    = leg_drain.sweep_token;

  sng_ecc_if leg_ecc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_ecc_if fanout_ecc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(ecc_gap_t)
  ) ecc_gap (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ecc_report    = leg_ecc.report;
  assign ecc_gap_valid = ecc_gap.valid;
  assign ecc_gap_data  = ecc_gap.data;
  assign ecc_gap.ready = ecc_gap_ready;

  sng_leg_state u_leg (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl.unit),
      .rec_in   (rec_if.dst),
      .walk_out (walk_if.src),
      .gap_in   (gap_if.dst),
      .host     (leg_host.unit),
      .scrub    (scrub_if.slice),
      .drain    (leg_drain.unit),
      .ecc      (leg_ecc),
      .ecc_gap  (ecc_gap.src),
      .events   (events),
      .init_done(leg_init_done)
  );

  sng_fanout #(
      .SHADOW_EN(SHADOW_EN)
  ) u_fanout (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl.unit),
      .walk_in  (walk_if.dst),
      .upd_out  (upd_if),
      .host     (fan_host.unit),
      .wset     (wset_if.engine),
      .ecc      (fanout_ecc),
      .drain    (fan_drain.unit),
      .init_done(fan_init_done)
  );

endmodule
