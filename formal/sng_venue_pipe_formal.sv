// Sequencer proof harness

module sng_venue_pipe_formal
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned PROOF_CHANNELS = 2,
    parameter int unsigned PROOF_SEQS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic      [LANES_PER_VENUE-1:0]              head_valid,
    input lane_rec_t [LANES_PER_VENUE-1:0]              head,
    input logic      [LANES_PER_VENUE-1:0][SLICE_W-1:0] head_slice,
    input logic      [LANES_PER_VENUE-1:0]              verdict_valid,
    input verdict_t  [LANES_PER_VENUE-1:0]              verdict,

    input logic                                       fwd_ready,
    input logic [        EPOCH_W-1:0]                 epoch,
    input logic [LANES_PER_VENUE-1:0][TAG_FRAMES-1:0] tag_busy,
    input logic                                       offer_valid,
    input logic [         SLOT_W-1:0]                 offer_slot,
    input logic                                       note_ready,
    input logic                                       ecc_valid,
    input logic [                 CHAN_W-1:0]         ecc_channel,
    input logic                                       ecc_lane
);

  localparam int unsigned LPV = LANES_PER_VENUE;

  // Code of the duplicate action in the pipe's action enum
  localparam logic [2:0] ACTION_DUPLICATE = 3'd3;

  logic        [    LPV-1:0]                     head_ready;
  logic                                          fwd_valid;
  slice_rec_t                                    fwd;
  logic        [SLICE_W-1:0]                     fwd_slice;
  logic        [    LPV-1:0]                     tag_open;
  logic        [    LPV-1:0][       FRAME_W-1:0] tag_open_frame;
  logic        [    LPV-1:0]                     tag_open_verdict;
  logic        [    LPV-1:0]                     tag_open_kill;
  logic        [    LPV-1:0]                     tag_close;
  logic        [    LPV-1:0][       FRAME_W-1:0] tag_close_frame;
  slot_take_t                                    take;
  logic                                          note_valid;
  gap_note_t                                     note;
  logic        [ EPOCHS-1:0]                     busy;
  logic        [    LPV-1:0][EV_TRACK_COUNT-1:0] lane_events;
  chan_state_t                                   host_view;
  logic                                          host_committed_top;
  logic                                          host_speculative_top;
  logic                                          ecc_take;

  logic                                          started_q = 1'b0;
  logic        [    LPV-1:0]                     waiting_q;
  lane_rec_t   [    LPV-1:0]                     held_q;
  logic        [    LPV-1:0]                     seen_head_q;
  logic        [    LPV-1:0][       FRAME_W-1:0] head_frame_q;
  logic        [    LPV-1:0][       FRAME_W-1:0] verdict_next_q;

  sng_venue_pipe #(
      .VENUE(0),
      .CHANS(PROOF_CHANNELS)
  ) u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (1'b1),
      .gap_hold            (HOLD_W'(2)),
      .head_valid          (head_valid),
      .head_ready          (head_ready),
      .head                (head),
      .head_slice          (head_slice),
      .verdict_valid       (verdict_valid),
      .verdict             (verdict),
      .fwd_valid           (fwd_valid),
      .fwd_ready           (fwd_ready),
      .fwd                 (fwd),
      .fwd_slice           (fwd_slice),
      .epoch               (epoch),
      .tag_busy            (tag_busy),
      .offer_valid         (offer_valid),
      .offer_slot          (offer_slot),
      .tag_open            (tag_open),
      .tag_open_frame      (tag_open_frame),
      .tag_open_verdict    (tag_open_verdict),
      .tag_open_kill       (tag_open_kill),
      .tag_close           (tag_close),
      .tag_close_frame     (tag_close_frame),
      .take                (take),
      .note_valid          (note_valid),
      .note_ready          (note_ready),
      .note                (note),
      .busy                (busy),
      .lane_events         (lane_events),
      .ecc_valid           (ecc_valid),
      .ecc_channel         (ecc_channel),
      .ecc_lane            (ecc_lane),
      .ecc_take            (ecc_take),
      .host_channel        ('0),
      .host_write          (1'b0),
      .host_seq            ('0),
      .host_sync           (1'b0),
      .host_view           (host_view),
      .host_committed_top  (host_committed_top),
      .host_speculative_top(host_speculative_top)
  );

  // Start in reset, then stay out of it
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q ? rst_n : !rst_n);
  end

  // Follow each lane's head and verdict order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      held_q <= '0;
      seen_head_q <= '0;
      head_frame_q <= '0;
      verdict_next_q <= '0;
    end else begin
      for (int x = 0; x < LPV; x++) begin
        waiting_q[x] <= head_valid[x] && !head_ready[x];
        held_q[x] <= head[x];
        if (head_valid[x]) begin
          seen_head_q[x]  <= 1'b1;
          head_frame_q[x] <= head[x].frame;
        end
        if (verdict_valid[x]) begin
          verdict_next_q[x] <= verdict[x].frame + 1'b1;
        end
      end
    end
  end

  // Lanes behave as FIFO outputs of a parser: a head holds up to the cycle of its registered pop, frames count up
  // by one from 0, verdicts come once per frame in frame order, and sequence numbers stay within a few of 0, or of the
  // top of their range where C and S reach 2^32
  always_comb begin
    for (int x = 0; x < LPV; x++) begin
      if (started_q && rst_n) begin
        if (waiting_q[x]) begin
          assume (head_valid[x] && head[x] == held_q[x]);
        end
        if (head_valid[x]) begin
          assume (head[x].body.channel < CHANNEL_W'(PROOF_CHANNELS));
`ifdef PROOF_TOP
          assume (head[x].body.seq >= '0 - SEQ_W'(PROOF_SEQS));
`else
          assume (head[x].body.seq < SEQ_W'(PROOF_SEQS));
`endif
          assume (head[x].lane == LANE_W'(x));
          // A record's frame has no verdict yet or one of the last 64, as the lane FIFO holds 64 records
          assume (FRAME_W'(verdict_next_q[x] - head[x].frame) <= FRAME_W'(LANE_FIFO_DEPTH));
          if (seen_head_q[x]) begin
            assume (head[x].frame == head_frame_q[x] || head[x].frame == head_frame_q[x] + 1'b1);
          end else begin
            assume (head[x].frame == '0);
          end
        end
        if (verdict_valid[x]) begin
          assume (verdict[x].frame == verdict_next_q[x]);
          assume (verdict[x].lane == LANE_W'(x));
        end
      end
    end
  end

  // A gap request names a channel of the proof, and may change or drop while it waits, which the pipe allows
  always_comb begin
    if (started_q && rst_n && ecc_valid) begin
      assume (32'(ecc_channel) < PROOF_CHANNELS);
    end
  end

`ifndef ECC_GAP_REQUESTS
  // Keep the slices' gap requests out of the main proof, which has one of its own at a smaller depth
  always_comb begin
    assume (!ecc_valid);
  end
`endif

  // A take report names the slot, lane and frame stamped on the record forwarded in the take cycle
  always_comb begin
    if (started_q && rst_n && take.valid) begin
      assert (fwd_valid && fwd.order.spec && fwd.order.slot == take.slot);
      assert (fwd.order.tag == {take.lane, take.frame[TAG_FRAME_W-1:0]});
    end
  end

  // Reach a duplicate, a declared gap and a record applied again after its first copy was killed
  logic [LPV-1:0] killed_once_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      killed_once_q <= '0;
    end else begin
      for (int x = 0; x < LPV; x++) begin
        if (verdict_valid[x] && verdict[x].kill) begin
          killed_once_q[x] <= 1'b1;
        end
      end
    end
  end

  // Reach both lanes forwarding in back to back cycles while each waits for its pop
  logic forward_q;
  logic forward_sel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
      forward_sel_q <= 1'b0;
    end else begin
      forward_q <= u_pipe.forward;
      forward_sel_q <= u_pipe.sel;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      cover (forward_q && u_pipe.forward && u_pipe.sel != forward_sel_q);
      cover (lane_events[0][EV_TRACK_DUPLICATE] || lane_events[1][EV_TRACK_DUPLICATE]);
      cover (take.valid && take.verdict && take.kill);
      cover (lane_events[0][EV_TRACK_GAP] || lane_events[1][EV_TRACK_GAP]);
      cover (killed_once_q[0] && lane_events[1][EV_TRACK_APPLIED] && u_pipe.chan_q[0].committed != '0);
    end
  end

`ifdef PROOF_TOP
  // Reach a copy of 0xFFFFFFFF dropped after its twin committed
  always_comb begin
    if (started_q && rst_n) begin
      cover (u_pipe.grant[1] && u_pipe.action[1] == ACTION_DUPLICATE && head[1].body.channel == '0 &&
             head[1].body.seq == '1 && u_pipe.committed_top_q[0]);
    end
  end
`endif

`ifdef ECC_GAP_REQUESTS
  always_comb begin
    if (started_q && rst_n) begin
      cover (ecc_take && head_valid[0] && u_pipe.age_q[0] >= HOLD_W'(2));
      cover (u_pipe.accept && u_pipe.declares_gap[u_pipe.sel] && ecc_valid);
    end
  end
`endif

endmodule
