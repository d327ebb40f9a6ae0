// Scrubber of both builds with flat ports

module sng_scrubber_builds
  import sng_pkg::*;
#(
    parameter int unsigned BUILDS = 2
) (
    input logic              clk,
    input logic              rst_n,
    input cfg_t [BUILDS-1:0] cfg,

    // Frame controller broadcast
    input slot_state_e [BUILDS-1:0][        SLOTS-1:0] slot_state,
    input logic        [BUILDS-1:0][        SLOTS-1:0] slot_release,
    input logic        [BUILDS-1:0][      EPOCH_W-1:0] epoch,
    input logic        [BUILDS-1:0][       EPOCHS-1:0] drained,
    input logic        [BUILDS-1:0]                    inhibit,
    input logic        [BUILDS-1:0]                    gap_sweep,
    input logic        [BUILDS-1:0][SWEEP_TOKEN_W-1:0] sweep_token,

    // Bank pass commands
    output logic      [BUILDS-1:0][BANKS-1:0] fix_req_valid,
    output fix_t      [BUILDS-1:0][BANKS-1:0] fix_req,
    input  logic      [BUILDS-1:0][BANKS-1:0] fix_req_ready,
    input  logic      [BUILDS-1:0][BANKS-1:0] fix_done_valid,
    input  fix_done_t [BUILDS-1:0][BANKS-1:0] fix_done,

    // Scrub pass reads
    output logic      [BUILDS-1:0][SLICES-1:0]             leg_pass_open,
    output logic      [BUILDS-1:0][SLICES-1:0][PASS_W-1:0] leg_pass,
    output logic      [BUILDS-1:0][SLICES-1:0]             leg_req_valid,
    output logic      [BUILDS-1:0][SLICES-1:0][ LEG_W-1:0] leg_req_leg,
    input  logic      [BUILDS-1:0][SLICES-1:0]             leg_req_ready,
    input  logic      [BUILDS-1:0][SLICES-1:0]             leg_rsp_valid,
    input  leg_view_t [BUILDS-1:0][SLICES-1:0]             leg_rsp,

    // Table notes
    input  logic      [BUILDS-1:0] note_cmd_valid,
    input  host_req_t [BUILDS-1:0] note_cmd,
    input  logic      [BUILDS-1:0] note_busy,
    output logic      [BUILDS-1:0] note_hold,

    // Weight sets
    output logic [BUILDS-1:0][BASKETS-1:0] set_sel,
    output logic [BUILDS-1:0]              swap_active,

    // Host window
    input  logic      [BUILDS-1:0] host_req_valid,
    output logic      [BUILDS-1:0] host_req_ready,
    input  host_req_t [BUILDS-1:0] host_req,
    output logic      [BUILDS-1:0] host_rsp_valid,
    output host_rsp_t [BUILDS-1:0] host_rsp,

    output ecc_report_t                  [BUILDS-1:0][   ECC_REPORTS-1:0] ecc_report,
    output logic                         [BUILDS-1:0][EV_SCRUB_COUNT-1:0] events,
    output sng_scrub_pkg::scrub_status_t [BUILDS-1:0]                     status,
    output logic                         [BUILDS-1:0]                     init_done
);

  // Build 0 holds the shadow lists, build 1 is the lean one
  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    sng_ctl_if ctl (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_fix_if fix_if[BANKS] (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_table_note_if note_if (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_leg_read_if leg_if[SLICES] (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_wset_if wset_if (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_host_if host_if (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign ctl.slot_state   = slot_state[build];
    assign ctl.slot_release = slot_release[build];
    assign ctl.epoch        = epoch[build];
    assign ctl.drained      = drained[build];
    assign ctl.inhibit      = inhibit[build];
    assign ctl.gap_sweep    = gap_sweep[build];
    assign ctl.sweep_token  = sweep_token[build];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign fix_req_valid[build][bank] = fix_if[bank].req_valid;
      assign fix_req[build][bank]       = fix_if[bank].req;
      assign fix_if[bank].req_ready     = fix_req_ready[build][bank];
      assign fix_if[bank].done_valid    = fix_done_valid[build][bank];
      assign fix_if[bank].done          = fix_done[build][bank];
    end

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      assign leg_pass_open[build][slice] = leg_if[slice].pass_open;
      assign leg_pass[build][slice]      = leg_if[slice].pass;
      assign leg_req_valid[build][slice] = leg_if[slice].req_valid;
      assign leg_req_leg[build][slice]   = leg_if[slice].req_leg;
      assign leg_if[slice].req_ready     = leg_req_ready[build][slice];
      assign leg_if[slice].rsp_valid     = leg_rsp_valid[build][slice];
      assign leg_if[slice].rsp           = leg_rsp[build][slice];
    end

    assign set_sel[build]        = wset_if.set_sel;
    assign swap_active[build]    = wset_if.swap_active;

    assign note_if.cmd_valid     = note_cmd_valid[build];
    assign note_if.cmd           = note_cmd[build];
    assign note_if.busy          = note_busy[build];
    assign note_hold[build]      = note_if.hold;

    assign host_if.req_valid     = host_req_valid[build];
    assign host_if.req           = host_req[build];
    assign host_req_ready[build] = host_if.req_ready;
    assign host_rsp_valid[build] = host_if.rsp_valid;
    assign host_rsp[build]       = host_if.rsp;

    sng_ecc_if ecc_if (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign ecc_report[build] = ecc_if.report;

    sng_scrubber #(
        .SHADOW_EN(build == 0)
    ) u_scrubber (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg[build]),
        .ctl      (ctl),
        .fix      (fix_if),
        .leg      (leg_if),
        .wset     (wset_if),
        .host     (host_if),
        .note     (note_if),
        .ecc      (ecc_if),
        .events   (events[build]),
        .status   (status[build]),
        .init_done(init_done[build])
    );
  end

endmodule
