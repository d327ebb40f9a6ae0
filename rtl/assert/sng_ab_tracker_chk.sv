// Sequencer checks

module sng_ab_tracker_chk
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned VENUE = 0,
    parameter int unsigned CHANS = CHANNELS
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic        [LANES_PER_VENUE-1:0]                    head_valid,
    input logic        [LANES_PER_VENUE-1:0]                    head_ready,
    input lane_rec_t   [LANES_PER_VENUE-1:0]                    head,
    input logic        [LANES_PER_VENUE-1:0]                    verdict_valid,
    input verdict_t    [LANES_PER_VENUE-1:0]                    verdict,
    input logic                                                 fwd_valid,
    input logic                                                 fwd_ready,
    input slice_rec_t                                           fwd,
    input logic                                                 take,
    input logic                                                 offer_valid,
    input chan_state_t [          CHANS-1:0]                    chan_q,
    input logic        [          CHANS-1:0]                    c_top,
    input logic        [          CHANS-1:0]                    s_top,
    input logic        [LANES_PER_VENUE-1:0][VERDICT_TABLE-1:0] known_q,
    input logic        [LANES_PER_VENUE-1:0]                    grant,
    input logic        [LANES_PER_VENUE-1:0][              2:0] action,
    input logic        [LANES_PER_VENUE-1:0]                    known,
    input logic        [LANES_PER_VENUE-1:0]                    declares_gap,
    input logic                                                 accept,
    input logic                                                 sel,
    input logic        [         CHAN_W-1:0]                    host_channel,
    input logic                                                 host_write,
    input logic        [          SEQ_W-1:0]                    host_seq,
    input logic                                                 host_sync,
    input logic                                                 note_valid,
    input logic                                                 note_ready,
    input logic                                                 ecc_valid,
    input logic        [         CHAN_W-1:0]                    ecc_channel,
    input logic                                                 ecc_take
);

  localparam int unsigned LPV = LANES_PER_VENUE;

  // Code of the duplicate action in the pipe's action enum
  localparam logic [2:0] ACTION_DUPLICATE = 3'd3;

  // Shadow of each channel: next committed sequence and the one speculative run
  logic [ CHANS-1:0]              shadow_synced_q;
  logic [ CHANS-1:0][    SEQ_W:0] shadow_next_q;
  logic [ CHANS-1:0]              shadow_run_q;
  logic [ CHANS-1:0][ LANE_W-1:0] shadow_lane_q;
  logic [ CHANS-1:0][FRAME_W-1:0] shadow_frame_q;
  logic [ CHANS-1:0][    SEQ_W:0] shadow_spec_q;
  logic [ CHANS-1:0]              shadow_synced_d;
  logic [ CHANS-1:0][    SEQ_W:0] shadow_next_d;
  logic [ CHANS-1:0]              shadow_run_d;
  logic [ CHANS-1:0][ LANE_W-1:0] shadow_lane_d;
  logic [ CHANS-1:0][FRAME_W-1:0] shadow_frame_d;
  logic [ CHANS-1:0][    SEQ_W:0] shadow_spec_d;
  logic [CHAN_W-1:0]              rec_channel;
  logic [   SEQ_W:0]              rec_seq;
  logic [LANE_W-1:0]              rec_lane;
  logic                           rec_own;
  logic                           rec_in_order;
  logic                           rec_gap_ahead;
  logic [   LPV-1:0]              dup_after_twin;

  logic [   LPV-1:0]              seen_verdict_q;
  logic [   LPV-1:0][FRAME_W-1:0] last_verdict_q;

`ifndef FORMAL
  // Lane heads hold still while they wait
  for (genvar x = 0; x < LPV; x++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[x] && !head_ready[x] |=> head_valid[x] && $stable(
        head[x]
    ))
    else $error("lane %0d head changed while waiting", VENUE * LPV + x);

    assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid[x] |-> verdict[x].lane == LANE_W'(VENUE * LPV + x))
    else $error("verdict on lane %0d names another lane", VENUE * LPV + x);

    // Verdicts of a lane arrive in frame order
    assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid[x] && seen_verdict_q[x] |-> verdict[x].frame == last_verdict_q[x] + 1'b1)
    else $error("verdict out of frame order on lane %0d", VENUE * LPV + x);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_verdict_q <= '0;
      last_verdict_q <= '0;
    end else begin
      for (int x = 0; x < LPV; x++) begin
        if (verdict_valid[x]) begin
          seen_verdict_q[x] <= 1'b1;
          last_verdict_q[x] <= verdict[x].frame;
        end
      end
    end
  end

`endif

  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else $error("two lanes granted at once");

  // A granted head pops in the next cycle, and a head waiting for its pop is shown but not granted again
  logic [LPV-1:0] grant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant;
    end
  end

  for (genvar x = 0; x < LPV; x++) begin : g_pop
    a_pop_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n) head_ready[x] == grant_q[x])
    else $error("lane %0d pop does not follow its grant", VENUE * LPV + x);

    a_pop_shown :
    assert property (@(posedge clk) disable iff (!rst_n) !head_ready[x] || (head_valid[x] && !grant[x]))
    else $error("lane %0d pop without its head, or its head granted twice", VENUE * LPV + x);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !take || offer_valid)
  else $error("slot taken without an offer");

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid && !fwd_ready |=> fwd_valid && $stable(
      fwd
  ))
  else $error("forwarded record changed under backpressure");
`endif

  // Channel invariants, on C and S with their bit 32
  for (genvar c = 0; c < CHANS; c++) begin : g_chan
    logic [SEQ_W:0] committed;
    logic [SEQ_W:0] speculative;

    assign committed   = {c_top[c], chan_q[c].committed};
    assign speculative = {s_top[c], chan_q[c].speculative};

    assert property (@(posedge clk) disable iff (!rst_n) !chan_q[c].synced || committed <= speculative)
    else $error("channel %0d: C above S", c);

    assert property (@(posedge clk) disable iff (!rst_n) chan_q[c].owned || committed == speculative)
    else $error("channel %0d: unowned with S != C", c);

    assert property (@(posedge clk) disable iff (!rst_n) chan_q[c].synced || !chan_q[c].owned)
    else $error("channel %0d: owned while unsynchronized", c);

    // The owner is a frame without a verdict
    assert property (@(posedge clk) disable iff (!rst_n)
      !chan_q[c].owned ||
        (chan_q[c].owner_lane[LANE_W-1] == 1'(VENUE) &&
         !known_q[chan_q[c].owner_lane[0]][VERDICT_TABLE_W'(chan_q[c].owner_frame)]))
    else $error("channel %0d: owner has a verdict", c);
  end

  // Apply the granted record, then the verdicts, then a host write, as the channel table does
  assign rec_channel = head[sel].body.channel[CHAN_W-1:0];
  assign rec_seq = (SEQ_W + 1)'(head[sel].body.seq);
  assign rec_lane = LANE_W'(VENUE * LPV + 32'(sel));
  assign rec_own = shadow_run_q[rec_channel] && shadow_lane_q[rec_channel] == rec_lane &&
      shadow_frame_q[rec_channel] == head[sel].frame;

  always_comb begin
    shadow_synced_d = shadow_synced_q;
    shadow_next_d = shadow_next_q;
    shadow_run_d = shadow_run_q;
    shadow_lane_d = shadow_lane_q;
    shadow_frame_d = shadow_frame_q;
    shadow_spec_d = shadow_spec_q;

    if (accept) begin
      if (known[sel]) begin
        shadow_synced_d[rec_channel] = 1'b1;
        shadow_next_d[rec_channel] = rec_seq + 1'b1;
        shadow_run_d[rec_channel] = 1'b0;
      end else begin
        shadow_run_d[rec_channel]   = 1'b1;
        shadow_lane_d[rec_channel]  = rec_lane;
        shadow_frame_d[rec_channel] = head[sel].frame;
        shadow_spec_d[rec_channel]  = rec_seq + 1'b1;
      end
    end

    for (int c = 0; c < CHANS; c++) begin
      for (int y = 0; y < LPV; y++) begin
        if (verdict_valid[y] && shadow_run_d[c] && shadow_lane_d[c] == LANE_W'(VENUE * LPV + y) &&
            shadow_frame_d[c] == verdict[y].frame) begin
          if (!verdict[y].kill) begin
            shadow_next_d[c] = shadow_spec_d[c];
          end
          shadow_run_d[c] = 1'b0;
        end
      end
    end

    if (host_write) begin
      shadow_synced_d[host_channel] = host_sync;
      shadow_next_d[host_channel] = (SEQ_W + 1)'(host_seq);
      shadow_run_d[host_channel] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_synced_q <= '0;
      shadow_next_q <= '0;
      shadow_run_q <= '0;
      shadow_lane_q <= '0;
      shadow_frame_q <= '0;
      shadow_spec_q <= '0;
    end else begin
      shadow_synced_q <= shadow_synced_d;
      shadow_next_q <= shadow_next_d;
      shadow_run_q <= shadow_run_d;
      shadow_lane_q <= shadow_lane_d;
      shadow_frame_q <= shadow_frame_d;
      shadow_spec_q <= shadow_spec_d;
    end
  end

  // Each sequence number applies at most once and in order: an accepted record continues its own
  // frame's run, or the committed sequence when no other frame runs; only a declared gap skips ahead
  assign rec_in_order = rec_own ? rec_seq == shadow_spec_q[rec_channel] :
      !shadow_run_q[rec_channel] && rec_seq == shadow_next_q[rec_channel];
  assign rec_gap_ahead = !shadow_run_q[rec_channel] && rec_seq > shadow_next_q[rec_channel];

  assert property (@(posedge clk) disable iff (!rst_n)
    !accept || !shadow_synced_q[rec_channel] || (declares_gap[sel] ? rec_gap_ahead : rec_in_order))
  else $error("channel %0d: sequence %0d applied out of order or twice", rec_channel, rec_seq);

  assert property (@(posedge clk) disable iff (!rst_n) !(accept && declares_gap[sel]) || known[sel])
  else $error("channel %0d: gap declared by a frame without its commit", rec_channel);

  // A slice's gap request moves only its channel's gap epoch, and never takes a busy note register
  a_ecc_gap_note_free :
  assert property (@(posedge clk) disable iff (!rst_n) !ecc_take || (ecc_valid && (!note_valid || note_ready)))
  else $error("gap request taken while the note register is busy");

  a_ecc_gap_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(ecc_take && accept && declares_gap[sel]))
  else $error("gap request and a lane's gap declared in one cycle");

  logic                   ecc_take_q;
  logic [     CHAN_W-1:0] ecc_channel_q;
  logic [GAP_EPOCH_W-1:0] ecc_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_take_q <= 1'b0;
    end else begin
      ecc_take_q <= ecc_take;
    end
    ecc_channel_q <= ecc_channel;
    ecc_epoch_q   <= chan_q[ecc_channel].gap_epoch;
  end

  a_ecc_gap_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ecc_take_q || (chan_q[ecc_channel_q].gap_epoch == ecc_epoch_q + 1'b1))
  else $error("channel %0d: gap request did not move the gap epoch", ecc_channel_q);

  // A duplicate is dropped only once its twin has committed, or when it repeats its own frame's run
  for (genvar x = 0; x < LPV; x++) begin : g_dup
    logic [CHAN_W-1:0] channel;
    logic              own;

    assign channel = head[x].body.channel[CHAN_W-1:0];
    assign own = shadow_run_q[channel] && shadow_lane_q[channel] == LANE_W'(VENUE * LPV + x) &&
        shadow_frame_q[channel] == head[x].frame;
    assign dup_after_twin[x] = (SEQ_W + 1)'(head[x].body.seq) < shadow_next_q[channel] ||
        (own && (SEQ_W + 1)'(head[x].body.seq) < shadow_spec_q[channel]);

    assert property (@(posedge clk) disable iff (!rst_n)
      !(grant[x] && action[x] == ACTION_DUPLICATE) || !shadow_synced_q[channel] || dup_after_twin[x])
    else
      $error(
          "lane %0d: sequence %0d dropped before its twin committed",
          VENUE * LPV + x,
          head[x].body.seq
      );
  end

endmodule

bind sng_venue_pipe sng_ab_tracker_chk #(
    .VENUE(VENUE),
    .CHANS(CHANS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_valid   (head_valid),
    .head_ready   (head_ready),
    .head         (head),
    .verdict_valid(verdict_valid),
    .verdict      (verdict),
    .fwd_valid    (fwd_valid),
    .fwd_ready    (fwd_ready),
    .fwd          (fwd),
    .take         (taking),
    .offer_valid  (offer_valid),
    .chan_q       (chan_q),
    .c_top        (committed_top_q),
    .s_top        (speculative_top_q),
    .known_q      (known_q),
    .grant        (grant),
    .action       (action),
    .known        (known),
    .declares_gap (declares_gap),
    .accept       (accept),
    .sel          (sel),
    .host_channel (host_channel),
    .host_write   (host_write),
    .host_seq     (host_seq),
    .host_sync    (host_sync),
    .note_valid   (note_valid),
    .note_ready   (note_ready),
    .ecc_valid    (ecc_valid),
    .ecc_channel  (ecc_channel),
    .ecc_take     (ecc_take)
);
