// Scrubber of both builds with flat ports

module sng_scrubber_builds
  import sng_pkg::*;
#(
    parameter int unsigned BUILDS = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input cfg_t [BUILDS-1:0]      cfg,

    // Frame controller broadcast
    input slot_state_e [BUILDS-1:0][        SLOTS-1:0] slot_state,
    input logic        [BUILDS-1:0][        SLOTS-1:0] slot_release,
    input logic        [BUILDS-1:0][      EPOCH_W-1:0] epoch,
    input logic        [BUILDS-1:0][       EPOCHS-1:0] drained,
    input logic        [BUILDS-1:0]                    inhibit,
    input logic        [BUILDS-1:0]                    gap_sweep,
    input logic        [BUILDS-1:0][SWEEP_TOKEN_W-1:0] sweep_token,

    // Bank background ports and fixes
    output logic    [BUILDS-1:0][BANKS-1:0] bg_req_valid,
    output bg_req_t [BUILDS-1:0][BANKS-1:0] bg_req,
    input  logic    [BUILDS-1:0][BANKS-1:0] bg_req_ready,
    input  logic    [BUILDS-1:0][BANKS-1:0] bg_rsp_valid,
    input  bg_rsp_t [BUILDS-1:0][BANKS-1:0] bg_rsp,
    output logic    [BUILDS-1:0][BANKS-1:0] fix_valid,
    output fix_t    [BUILDS-1:0][BANKS-1:0] fix_data,
    input  logic    [BUILDS-1:0][BANKS-1:0] fix_ready,

    // Committed leg reads
    output logic      [BUILDS-1:0][SLICES-1:0]            leg_req_valid,
    output logic      [BUILDS-1:0][SLICES-1:0][LEG_W-1:0] leg_req_leg,
    input  logic      [BUILDS-1:0][SLICES-1:0]            leg_req_ready,
    input  logic      [BUILDS-1:0][SLICES-1:0]            leg_rsp_valid,
    input  leg_view_t [BUILDS-1:0][SLICES-1:0]            leg_rsp,

    // Weight sets
    output logic [BUILDS-1:0][BASKETS-1:0] set_sel,
    output logic [BUILDS-1:0]              swap_active,

    // Host window
    input  logic      [BUILDS-1:0] host_req_valid,
    output logic      [BUILDS-1:0] host_req_ready,
    input  host_req_t [BUILDS-1:0] host_req,
    output logic      [BUILDS-1:0] host_rsp_valid,
    output host_rsp_t [BUILDS-1:0] host_rsp,

    output logic [BUILDS-1:0][EV_SCRUB_COUNT-1:0] events,
    output logic [BUILDS-1:0]                     init_done
);

  // Build 0 holds the shadow lists, build 1 is the lean one
  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    sng_ctl_if ctl (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_bg_if bg_if[BANKS] (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_stream_if #(
        .T(fix_t)
    ) fix_if[BANKS] (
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
      assign bg_req_valid[build][bank] = bg_if[bank].req_valid;
      assign bg_req[build][bank]       = bg_if[bank].req;
      assign bg_if[bank].req_ready     = bg_req_ready[build][bank];
      assign bg_if[bank].rsp_valid     = bg_rsp_valid[build][bank];
      assign bg_if[bank].rsp           = bg_rsp[build][bank];
      assign fix_valid[build][bank]    = fix_if[bank].valid;
      assign fix_data[build][bank]     = fix_if[bank].data;
      assign fix_if[bank].ready        = fix_ready[build][bank];
    end

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      assign leg_req_valid[build][slice] = leg_if[slice].req_valid;
      assign leg_req_leg[build][slice]   = leg_if[slice].req_leg;
      assign leg_if[slice].req_ready     = leg_req_ready[build][slice];
      assign leg_if[slice].rsp_valid     = leg_rsp_valid[build][slice];
      assign leg_if[slice].rsp           = leg_rsp[build][slice];
    end

    assign set_sel[build]        = wset_if.set_sel;
    assign swap_active[build]    = wset_if.swap_active;

    assign host_if.req_valid     = host_req_valid[build];
    assign host_if.req           = host_req[build];
    assign host_req_ready[build] = host_if.req_ready;
    assign host_rsp_valid[build] = host_if.rsp_valid;
    assign host_rsp[build]       = host_if.rsp;

    sng_scrubber #(
        .SHADOW_EN(build == 0)
    ) u_scrubber (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg[build]),
        .ctl      (ctl),
        .bg       (bg_if),
        .fix_out  (fix_if),
        .leg      (leg_if),
        .wset     (wset_if),
        .host     (host_if),
        .events   (events[build]),
        .init_done(init_done[build])
    );
  end

endmodule
