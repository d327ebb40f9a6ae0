// Sequencer and frame controller testbench harness

module sng_tracker_harness
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned N_DRAIN = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] gap_hold,

    // Lanes and verdicts
    input  logic [                  LANES-1:0] lane_valid,
    output logic [                  LANES-1:0] lane_ready,
    output logic [                  LANES-1:0] lane_take,
    input  logic [LANES*$bits(lane_rec_t)-1:0] lane_data,
    input  logic [                  LANES-1:0] verdict_valid,
    input  logic [ LANES*$bits(verdict_t)-1:0] verdict_data,

    // Slices
    output logic [                   SLICES-1:0] slice_valid,
    input  logic [                   SLICES-1:0] slice_ready,
    output logic [SLICES*$bits(slice_rec_t)-1:0] slice_data,

    // Host
    input  logic                         host_req_valid,
    output logic                         host_req_ready,
    input  logic [$bits(host_req_t)-1:0] host_req,
    output logic                         host_rsp_valid,
    output logic [$bits(host_rsp_t)-1:0] host_rsp,

    // Drain reports
    input logic [       N_DRAIN*EPOCHS-1:0] drain_busy,
    input logic [              N_DRAIN-1:0] drain_inhibit_valid,
    input logic [      N_DRAIN*EPOCH_W-1:0] drain_inhibit_epoch,
    input logic [              N_DRAIN-1:0] drain_sweep_done,
    input logic [N_DRAIN*SWEEP_TOKEN_W-1:0] drain_sweep_token,

    // Broadcast
    output logic [      SLOTS*2-1:0] slot_state,
    output logic [        SLOTS-1:0] slot_release,
    output logic [      EPOCH_W-1:0] epoch,
    output logic [       EPOCHS-1:0] drained,
    output logic                     inhibit,
    output logic                     gap_sweep,
    output logic [SWEEP_TOKEN_W-1:0] sweep_token,

    // Verdict messages and sent triggers
    output logic              msg_valid,
    input  logic              msg_ready,
    output logic [TRIG_W-1:0] msg_data,
    input  logic              trig_sent_valid,
    input  logic [ TAG_W-1:0] trig_sent_tag,

    input  logic [                 SLICES-1:0] ecc_gap_valid,
    output logic [                 SLICES-1:0] ecc_gap_ready,
    input  logic [SLICES*$bits(ecc_gap_t)-1:0] ecc_gap_data,

    output logic [              SLICES-1:0] gap_note_valid,
    output logic [   $bits(gap_note_t)-1:0] gap_note,
    output logic [LANES*EV_TRACK_COUNT-1:0] lane_events,
    output logic                            init_done
);

  cfg_t          cfg;
  sng_track_if frame_link (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sng_stream_if #(
      .T(lane_rec_t)
  ) lane_in[LANES] (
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
  ) slice_out[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_host_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain[N_DRAIN+1] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(gap_note_t)
  ) notes[SLICES] (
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

  always_comb begin
    cfg = '0;
    cfg.gap_hold = gap_hold;
  end

  // Flatten the interfaces for the testbench
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_in[l].valid = lane_valid[l];
    assign lane_in[l].data = lane_data[l*$bits(lane_rec_t)+:$bits(lane_rec_t)];
    assign lane_ready[l] = lane_in[l].ready;
    assign verdict[l].valid = verdict_valid[l];
    assign verdict[l].data = verdict_data[l*$bits(verdict_t)+:$bits(verdict_t)];
  end

  // Show the heads taken in each cycle, whose lanes pop in the next one
  for (genvar v = 0; v < VENUES; v++) begin : g_take
    assign lane_take[v*LANES_PER_VENUE+:LANES_PER_VENUE] = u_tracker.g_venue[v].u_pipe.grant;
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign slice_valid[s] = slice_out[s].valid;
    assign slice_data[s*$bits(slice_rec_t)+:$bits(slice_rec_t)] = slice_out[s].data;
    assign slice_out[s].ready = slice_ready[s];
  end

  // Source 0 is the sequencer, the others stand for the slices
  // Source 0 is the sequencer, the others stand for the slices
  for (genvar i = 0; i < N_DRAIN; i++) begin : g_drain
    assign drain[i+1].busy = drain_busy[i*EPOCHS+:EPOCHS];
    assign drain[i+1].inhibit_valid = drain_inhibit_valid[i];
    assign drain[i+1].inhibit_epoch = drain_inhibit_epoch[i*EPOCH_W+:EPOCH_W];
    assign drain[i+1].sweep_done = drain_sweep_done[i];
    assign drain[i+1].sweep_token = drain_sweep_token[i*SWEEP_TOKEN_W+:SWEEP_TOKEN_W];
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_note
    assign gap_note_valid[s] = notes[s].valid;
  end

  assign gap_note = notes[0].data;

  assign host.req_valid = host_req_valid;
  assign host.req = host_req;
  assign host_req_ready = host.req_ready;
  assign host_rsp_valid = host.rsp_valid;
  assign host_rsp = host.rsp;

  assign slot_state = ctl.slot_state;
  assign slot_release = ctl.slot_release;
  assign epoch = ctl.epoch;
  assign drained = ctl.drained;
  assign inhibit = ctl.inhibit;
  assign gap_sweep = ctl.gap_sweep;
  assign sweep_token = ctl.sweep_token;

  assign msg_valid = verdict_msg.valid;
  assign msg_data = verdict_msg.data;
  assign verdict_msg.ready = msg_ready;
  assign trig_sent.valid = trig_sent_valid;
  assign trig_sent.data = trig_sent_tag;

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

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_ecc_gap
    assign ecc_gap[slice].valid = ecc_gap_valid[slice];
    assign ecc_gap[slice].data  = ecc_gap_data[slice*$bits(ecc_gap_t)+:$bits(ecc_gap_t)];
    assign ecc_gap_ready[slice] = ecc_gap[slice].ready;
  end
  assign ecc_ctl.inhibit     = 1'b0;
  assign ecc_ctl.rebuild_all = 1'b0;

  sng_ab_tracker u_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .lane_in    (lane_in),
      .verdict    (verdict),
      .slice_out  (slice_out),
      .gap_note   (notes),
      .ecc_gap    (ecc_gap),
      .ctl        (ctl),
      .drain      (drain[0]),
      .frames     (frame_link),
      .host       (host),
      .lane_events(lane_events),
      .init_done  (init_done)
  );

  sng_frame_ctl #(
      .DRAIN_SOURCES(N_DRAIN + 1),
      .SWEEP_UNITS  ({{N_DRAIN{1'b1}}, 1'b0})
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

endmodule
