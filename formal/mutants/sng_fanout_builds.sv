// Fan-out engine of both builds with flat ports

module sng_fanout_builds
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

    // Walks in, updates out
    input  logic  [BUILDS-1:0]      walk_valid,
    output logic  [BUILDS-1:0]      walk_ready,
    input  walk_t [BUILDS-1:0]      walk_data,
    output logic  [BUILDS-1:0][1:0] upd_valid,
    input  logic  [BUILDS-1:0][1:0] upd_ready,
    output upd_t  [BUILDS-1:0][1:0] upd_data,

    // Host window
    input  logic      [BUILDS-1:0] host_req_valid,
    output logic      [BUILDS-1:0] host_req_ready,
    input  host_req_t [BUILDS-1:0] host_req,
    output logic      [BUILDS-1:0] host_rsp_valid,
    output host_rsp_t [BUILDS-1:0] host_rsp,

    // Weight sets
    input logic [BUILDS-1:0][BASKETS-1:0] set_sel,
    input logic [BUILDS-1:0]              swap_active,

    // Drain report
    output logic [BUILDS-1:0][       EPOCHS-1:0] busy,
    output logic [BUILDS-1:0]                    inhibit_valid,
    output logic [BUILDS-1:0][      EPOCH_W-1:0] inhibit_epoch,
    output logic [BUILDS-1:0]                    sweep_done,
    output logic [BUILDS-1:0][SWEEP_TOKEN_W-1:0] sweep_done_token,

    // ECC reports
    output ecc_report_t [BUILDS-1:0][ECC_REPORTS-1:0] ecc_report,

    output logic [BUILDS-1:0] init_done
);

  // Build 0 holds the shadow lists, build 1 is the lean one
  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    sng_ctl_if ctl (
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
    sng_host_if host_if (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_wset_if wset_if (
        .clk  (clk),
        .rst_n(rst_n)
    );
    sng_drain_if drain_if (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign ctl.slot_state      = slot_state[build];
    assign ctl.slot_release    = slot_release[build];
    assign ctl.epoch           = epoch[build];
    assign ctl.drained         = drained[build];
    assign ctl.inhibit         = inhibit[build];
    assign ctl.gap_sweep       = gap_sweep[build];
    assign ctl.sweep_token     = sweep_token[build];

    assign walk_if.valid       = walk_valid[build];
    assign walk_if.data        = walk_data[build];
    assign walk_ready[build]   = walk_if.ready;

    for (genvar port = 0; port < 2; port++) begin : g_port
      assign upd_valid[build][port] = upd_if[port].valid;
      assign upd_data[build][port]  = upd_if[port].data;
      assign upd_if[port].ready     = upd_ready[build][port];
    end

    assign host_if.req_valid       = host_req_valid[build];
    assign host_if.req             = host_req[build];
    assign host_req_ready[build]   = host_if.req_ready;
    assign host_rsp_valid[build]   = host_if.rsp_valid;
    assign host_rsp[build]         = host_if.rsp;

    assign wset_if.set_sel         = set_sel[build];
    assign wset_if.swap_active     = swap_active[build];

    assign busy[build]             = drain_if.busy;
    assign inhibit_valid[build]    = drain_if.inhibit_valid;
    assign inhibit_epoch[build]    = drain_if.inhibit_epoch;
    assign sweep_done[build]       = drain_if.sweep_done;
    assign sweep_done_token[build] = drain_if.sweep_token;

    sng_ecc_if ecc_if (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign ecc_report[build] = ecc_if.report;

    sng_fanout #(
        .SHADOW_EN(build == 0)
    ) u_fanout (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg[build]),
        .ctl      (ctl),
        .walk_in  (walk_if),
        .upd_out  (upd_if),
        .host     (host_if),
        .wset     (wset_if),
        .ecc      (ecc_if),
        .drain    (drain_if),
        .init_done(init_done[build])
    );
  end

endmodule
