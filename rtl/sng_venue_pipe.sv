// Sequencer pipe of one venue

module sng_venue_pipe
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned VENUE = 0,
    // Channels held; proofs run with fewer
    parameter int unsigned CHANS = CHANNELS
) (
    input logic              clk,
    input logic              rst_n,
    input logic              enable,
    input logic [HOLD_W-1:0] gap_hold,

    // Lane heads and verdicts
    input  logic      [LANES_PER_VENUE-1:0]              head_valid,
    output logic      [LANES_PER_VENUE-1:0]              head_ready,
    input  lane_rec_t [LANES_PER_VENUE-1:0]              head,
    input  logic      [LANES_PER_VENUE-1:0][SLICE_W-1:0] head_slice,
    input  logic      [LANES_PER_VENUE-1:0]              verdict_valid,
    input  verdict_t  [LANES_PER_VENUE-1:0]              verdict,

    // Forwarded records
    output logic                     fwd_valid,
    input  logic                     fwd_ready,
    output slice_rec_t               fwd,
    output logic       [SLICE_W-1:0] fwd_slice,

    // Frame controller
    input  logic       [        EPOCH_W-1:0]                     epoch,
    input  logic       [LANES_PER_VENUE-1:0][    TAG_FRAMES-1:0] tag_busy,
    input  logic                                                 offer_valid,
    input  logic       [         SLOT_W-1:0]                     offer_slot,
    output logic       [LANES_PER_VENUE-1:0]                     tag_open,
    output logic       [LANES_PER_VENUE-1:0][       FRAME_W-1:0] tag_open_frame,
    output logic       [LANES_PER_VENUE-1:0]                     tag_open_verdict,
    output logic       [LANES_PER_VENUE-1:0]                     tag_open_kill,
    output logic       [LANES_PER_VENUE-1:0]                     tag_close,
    output logic       [LANES_PER_VENUE-1:0][       FRAME_W-1:0] tag_close_frame,
    output slot_take_t                                           take,
    output logic                                                 note_valid,
    input  logic                                                 note_ready,
    output gap_note_t                                            note,
    output logic       [         EPOCHS-1:0]                     busy,
    output logic       [LANES_PER_VENUE-1:0][EV_TRACK_COUNT-1:0] lane_events,

    // Gap requests of slices that lost a record
    input  logic              ecc_valid,
    input  logic [CHAN_W-1:0] ecc_channel,
    input  logic              ecc_lane,
    output logic              ecc_take,

    // Channel table
    input  logic        [CHAN_W-1:0] host_channel,
    input  logic                     host_write,
    input  logic        [ SEQ_W-1:0] host_seq,
    input  logic                     host_sync,
    output chan_state_t              host_view,
    output logic                     host_committed_top,
    output logic                     host_speculative_top
);

  localparam int unsigned LPV = LANES_PER_VENUE;

  // A commit verdict can arrive up to two cycles before the frame's last record shows at the lane FIFO output,
  // so an empty lane closes its open frame only after three empty cycles.
  localparam int unsigned IDLE_W = 2;
  localparam logic [IDLE_W-1:0] IDLE_CLOSE = 2'd3;

  typedef enum logic [2:0] {
    ACT_WAIT,
    ACT_KILLED,
    ACT_BAD_CHANNEL,
    ACT_DUPLICATE,
    ACT_ACCEPT
  } action_e;

  // Channel and lane state
  chan_state_t [ CHANS-1:0]                    chan_q;
  chan_state_t [ CHANS-1:0]                    chan_d;
  // Bit 32 of C and S, set once sequence number 0xFFFFFFFF has been applied
  logic        [ CHANS-1:0]                    committed_top_q;
  logic        [ CHANS-1:0]                    committed_top_d;
  logic        [ CHANS-1:0]                    speculative_top_q;
  logic        [ CHANS-1:0]                    speculative_top_d;
  logic        [   LPV-1:0][VERDICT_TABLE-1:0] known_q;
  logic        [   LPV-1:0][VERDICT_TABLE-1:0] kill_q;
  logic        [   LPV-1:0][       HOLD_W-1:0] age_q;
  logic        [   LPV-1:0]                    open_q;
  logic        [   LPV-1:0][      FRAME_W-1:0] open_frame_q;
  logic        [   LPV-1:0]                    open_verdict_q;
  logic        [   LPV-1:0][       IDLE_W-1:0] idle_q;
  logic        [   LPV-1:0]                    slot_valid_q;
  logic        [   LPV-1:0][      FRAME_W-1:0] slot_frame_q;
  logic        [   LPV-1:0][       SLOT_W-1:0] slot_id_q;
  logic        [   LPV-1:0]                    pop_q;
  logic                                        turn_q;

  // Per-lane decision
  action_e     [   LPV-1:0]                    action;
  logic        [   LPV-1:0]                    known;
  logic        [   LPV-1:0]                    killed;
  logic        [   LPV-1:0]                    forwards;
  logic        [   LPV-1:0]                    heartbeat;
  logic        [   LPV-1:0]                    declares_gap;
  logic        [   LPV-1:0]                    opening;
  logic        [   LPV-1:0]                    new_slot;
  logic        [   LPV-1:0]                    eligible;
  logic        [   LPV-1:0]                    grant;
  logic        [   LPV-1:0]                    close_now;
  logic        [   LPV-1:0]                    same_cycle_verdict;
  logic                                        stage_free;
  logic                                        note_free;
  logic                                        ecc_turn_q;

  // Granted record; its lane and first-record flag are implied by the lane index and the open frame
  logic                                        sel;
  /* verilator lint_off UNUSEDSIGNAL */
  lane_rec_t                                   rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [CHAN_W-1:0]                    rec_channel;
  logic        [LANE_W-1:0]                    rec_lane;
  logic                                        accept;
  logic                                        forward;
  logic                                        taking;
  logic        [   SEQ_W:0]                    rec_next;
  slice_rec_t                                  fwd_d;

  function automatic logic [LANE_W-1:0] lane_id(input int unsigned index);
    return LANE_W'(VENUE * LPV + index);
  endfunction

  // Give the note register to a waiting gap request of a slice every other cycle, so that a lane's own gap waits at
  // most one cycle for it and the request at most one cycle for the lanes
  assign note_free = !note_valid || note_ready;
  assign ecc_take = ecc_valid && note_free && ecc_turn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_turn_q <= 1'b0;
    end else begin
      ecc_turn_q <= ecc_valid && !ecc_take;
    end
  end

  // Classify each lane head against its channel
  always_comb begin
    logic [CHAN_W-1:0] ci;
    logic              in_range;
    logic              own;
    logic              hold_done;
    logic              tag_ok;
    logic              slot_ok;

    stage_free = !fwd_valid || fwd_ready;
    for (int x = 0; x < LPV; x++) begin
      ci = head[x].body.channel[CHAN_W-1:0];
      in_range = head[x].body.channel < CHANNEL_W'(CHANS);
      own = chan_q[ci].owned && chan_q[ci].owner_lane == lane_id(x) &&
          chan_q[ci].owner_frame == head[x].frame;
      hold_done = age_q[x] >= gap_hold;

      known[x] = known_q[x][VERDICT_TABLE_W'(head[x].frame)];
      killed[x] = known[x] && kill_q[x][VERDICT_TABLE_W'(head[x].frame)];
      forwards[x] = head[x].body.rtype inside {REC_QUOTE, REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT};
      heartbeat[x] = head[x].body.rtype == REC_HEARTBEAT;
      opening[x] = !(open_q[x] && open_frame_q[x] == head[x].frame);
      new_slot[x] = !(slot_valid_q[x] && slot_frame_q[x] == head[x].frame);
      declares_gap[x] = 1'b0;

      if (killed[x]) begin
        action[x] = ACT_KILLED;
      end else if (!in_range) begin
        action[x] = ACT_BAD_CHANNEL;
      end else if (host_write && host_channel == ci) begin
        action[x] = ACT_WAIT;
      end else if (!chan_q[ci].synced) begin
        action[x] = known[x] ? ACT_ACCEPT : ACT_WAIT;
      end else if (committed_top_q[ci] || head[x].body.seq < chan_q[ci].committed) begin
        action[x] = ACT_DUPLICATE;
      end else if (chan_q[ci].owned && !own) begin
        action[x] = ACT_WAIT;
      end else if (speculative_top_q[ci] || head[x].body.seq < chan_q[ci].speculative) begin
        action[x] = ACT_DUPLICATE;
      end else if (head[x].body.seq == chan_q[ci].speculative) begin
        action[x] = ACT_ACCEPT;
      end else if (hold_done && known[x] && note_free && !ecc_take) begin
        action[x] = ACT_ACCEPT;
        declares_gap[x] = 1'b1;
      end else begin
        action[x] = ACT_WAIT;
      end

      // Hold a forwarded record until its tag, its slot and the next stage are free
      tag_ok  = !opening[x] || !tag_busy[x][head[x].frame[TAG_FRAME_W-1:0]];
      slot_ok = known[x] || !new_slot[x] || offer_valid;
      if (action[x] == ACT_ACCEPT && forwards[x] && !(stage_free && tag_ok && slot_ok)) begin
        action[x] = ACT_WAIT;
        declares_gap[x] = 1'b0;
      end

      // Skip a head already taken, which stays at the lane output until its pop
      eligible[x] = enable && head_valid[x] && !pop_q[x] && action[x] != ACT_WAIT;
    end
  end

  // Alternate between the lanes when both can go
  always_comb begin
    grant = '0;
    if (eligible[0] && eligible[1]) begin
      grant[turn_q] = 1'b1;
    end else begin
      grant = eligible;
    end
  end

  // Pop the granted head from a register a cycle later, to keep the lane ready off the decision path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_q <= '0;
    end else begin
      pop_q <= grant;
    end
  end

  assign head_ready = pop_q;
  assign sel = grant[1];
  assign rec = head[sel];
  assign rec_channel = rec.body.channel[CHAN_W-1:0];
  assign rec_lane = lane_id(32'(sel));
  assign accept = |grant && action[sel] == ACT_ACCEPT;
  assign forward = accept && forwards[sel];
  assign taking = forward && !known[sel] && new_slot[sel];
  assign rec_next = (SEQ_W + 1)'(rec.body.seq) + 1'b1;

  // Next channel state: the granted record, then verdicts, then a host write
  always_comb begin
    chan_d = chan_q;
    committed_top_d = committed_top_q;
    speculative_top_d = speculative_top_q;

    if (accept) begin
      if (known[sel]) begin
        {committed_top_d[rec_channel], chan_d[rec_channel].committed} = rec_next;
        {speculative_top_d[rec_channel], chan_d[rec_channel].speculative} = rec_next;
        chan_d[rec_channel].owned = 1'b0;
        chan_d[rec_channel].synced = 1'b1;
      end else begin
        {speculative_top_d[rec_channel], chan_d[rec_channel].speculative} = rec_next;
        chan_d[rec_channel].owned = 1'b1;
        chan_d[rec_channel].owner_lane = rec_lane;
        chan_d[rec_channel].owner_frame = rec.frame;
      end
      if (declares_gap[sel]) begin
        chan_d[rec_channel].gap_epoch = chan_q[rec_channel].gap_epoch + 1'b1;
      end
    end

    // A slice's gap moves only the gap epoch
    if (ecc_take) begin
      chan_d[ecc_channel].gap_epoch = chan_q[ecc_channel].gap_epoch + 1'b1;
    end

    for (int c = 0; c < CHANS; c++) begin
      for (int y = 0; y < LPV; y++) begin
        if (verdict_valid[y] && chan_d[c].owned && chan_d[c].owner_lane == lane_id(
                y
            ) && chan_d[c].owner_frame == verdict[y].frame) begin
          if (verdict[y].kill) begin
            chan_d[c].speculative = chan_d[c].committed;
            speculative_top_d[c]  = committed_top_d[c];
          end else begin
            chan_d[c].committed = chan_d[c].speculative;
            committed_top_d[c]  = speculative_top_d[c];
          end
          chan_d[c].owned = 1'b0;
        end
      end
    end

    if (host_write) begin
      chan_d[host_channel].committed = host_seq;
      chan_d[host_channel].speculative = host_seq;
      chan_d[host_channel].synced = host_sync;
      committed_top_d[host_channel] = 1'b0;
      speculative_top_d[host_channel] = 1'b0;
    end
  end

  assign host_view = chan_q[host_channel];
  assign host_committed_top = committed_top_q[host_channel];
  assign host_speculative_top = speculative_top_q[host_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANS; c++) begin
        chan_q[c] <= '0;
      end
      committed_top_q   <= '0;
      speculative_top_q <= '0;
    end else begin
      chan_q <= chan_d;
      committed_top_q <= committed_top_d;
      speculative_top_q <= speculative_top_d;
    end
  end

  // Verdict table: set an entry, and clear the one that frame n + 64 will use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= '0;
      kill_q  <= '0;
    end else begin
      for (int y = 0; y < LPV; y++) begin
        if (verdict_valid[y]) begin
          known_q[y][VERDICT_TABLE_W'(verdict[y].frame)] <= 1'b1;
          kill_q[y][VERDICT_TABLE_W'(verdict[y].frame)] <= verdict[y].kill;
          known_q[y][VERDICT_TABLE_W'(verdict[y].frame^FRAME_W'(LANE_FIFO_DEPTH))] <= 1'b0;
        end
      end
    end
  end

  // Close a lane's open frame once no record of it can follow
  always_comb begin
    for (int x = 0; x < LPV; x++) begin
      same_cycle_verdict[x] = verdict_valid[x] && verdict[x].frame == head[x].frame;
      // Hold the close while the lane shows a record already taken, because its next head is not out yet
      if (pop_q[x]) begin
        close_now[x] = 1'b0;
      end else if (head_valid[x]) begin
        close_now[x] = open_q[x] && (head[x].frame != open_frame_q[x] || killed[x]);
      end else begin
        close_now[x] = open_q[x] && open_verdict_q[x] && idle_q[x] == IDLE_CLOSE;
      end
    end
  end

  // Open frames, slots, gap hold ages and the lane turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      open_frame_q <= '0;
      open_verdict_q <= '0;
      slot_valid_q <= '0;
      slot_frame_q <= '0;
      slot_id_q <= '0;
      age_q <= '0;
      idle_q <= '0;
      turn_q <= 1'b0;
      tag_open <= '0;
      tag_open_frame <= '0;
      tag_open_verdict <= '0;
      tag_open_kill <= '0;
      tag_close <= '0;
      tag_close_frame <= '0;
    end else begin
      for (int x = 0; x < LPV; x++) begin
        tag_open[x] <= 1'b0;
        tag_close[x] <= close_now[x];
        tag_close_frame[x] <= open_frame_q[x];

        if (close_now[x]) begin
          open_q[x] <= 1'b0;
        end
        if (verdict_valid[x] && open_q[x] && verdict[x].frame == open_frame_q[x]) begin
          open_verdict_q[x] <= 1'b1;
        end

        if (grant[x] && forward && opening[x]) begin
          open_q[x] <= 1'b1;
          open_frame_q[x] <= head[x].frame;
          open_verdict_q[x] <= known[x] || same_cycle_verdict[x];
          tag_open[x] <= 1'b1;
          tag_open_frame[x] <= head[x].frame;
          tag_open_verdict[x] <= known[x] || same_cycle_verdict[x];
          tag_open_kill[x] <= killed[x] || (same_cycle_verdict[x] && verdict[x].kill);
        end

        if (grant[x] && taking) begin
          slot_valid_q[x] <= 1'b1;
          slot_frame_q[x] <= head[x].frame;
          slot_id_q[x] <= offer_slot;
        end

        // Count the cycle of a pending pop as busy, so the idle close bound still starts at an empty lane output
        if (head_valid[x] || pop_q[x]) begin
          idle_q[x] <= '0;
        end else if (idle_q[x] != IDLE_CLOSE) begin
          idle_q[x] <= idle_q[x] + 1'b1;
        end

        if (!head_valid[x] || grant[x] || pop_q[x]) begin
          age_q[x] <= '0;
        end else if (age_q[x] != '1) begin
          age_q[x] <= age_q[x] + 1'b1;
        end
      end

      if (eligible[0] && eligible[1]) begin
        turn_q <= !turn_q;
      end
    end
  end

  // Report the take a cycle late to keep the lane heads off the frame controller link. The frame controller keeps
  // the slot out of its offers while the report is pending.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take <= '0;
    end else begin
      take.valid <= taking;
      if (taking) begin
        take.lane <= rec_lane;
        take.frame <= rec.frame;
        take.slot <= offer_slot;
        take.verdict <= same_cycle_verdict[sel];
        take.kill <= verdict[sel].kill;
      end
    end
  end

  // Stamp and hold the forwarded record
  always_comb begin
    fwd_d.body = rec.body;
    fwd_d.venue_onehot = VENUES'(1) << VENUE;
    fwd_d.bucket0 = rec.bucket0;
    fwd_d.bucket1 = rec.bucket1;
    fwd_d.gap_epoch = chan_d[rec_channel].gap_epoch;
    fwd_d.order.spec = !known[sel];
    fwd_d.order.slot = (known[sel] || !new_slot[sel]) ? slot_id_q[sel] : offer_slot;
    fwd_d.order.epoch = epoch;
    fwd_d.order.tag = {rec_lane, rec.frame[TAG_FRAME_W-1:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
    end else if (forward) begin
      fwd_valid <= 1'b1;
    end else if (fwd_ready) begin
      fwd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (forward) begin
      fwd <= fwd_d;
      fwd_slice <= head_slice[sel];
    end
  end

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      busy[e] = fwd_valid && fwd.order.epoch == EPOCH_W'(e);
    end
  end

  // Count what each lane head did
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_events <= '0;
      note_valid <= 1'b0;
      note <= '0;
    end else begin
      if (accept && declares_gap[sel]) begin
        note_valid   <= 1'b1;
        note.channel <= {1'(VENUE), rec_channel};
        note.epoch   <= chan_d[rec_channel].gap_epoch;
      end else if (ecc_take) begin
        note_valid   <= 1'b1;
        note.channel <= {1'(VENUE), ecc_channel};
        note.epoch   <= chan_d[ecc_channel].gap_epoch;
      end else if (note_ready) begin
        note_valid <= 1'b0;
      end
      for (int x = 0; x < LPV; x++) begin
        lane_events[x] <= '0;
        if (grant[x]) begin
          lane_events[x][EV_TRACK_KILLED] <= action[x] == ACT_KILLED;
          lane_events[x][EV_TRACK_BAD_CHANNEL] <= action[x] == ACT_BAD_CHANNEL;
          lane_events[x][EV_TRACK_DUPLICATE] <= action[x] == ACT_DUPLICATE;
          lane_events[x][EV_TRACK_APPLIED] <= action[x] == ACT_ACCEPT && forwards[x];
          lane_events[x][EV_TRACK_HEARTBEAT] <= action[x] == ACT_ACCEPT && heartbeat[x];
          lane_events[x][EV_TRACK_BAD_TYPE] <= action[x] == ACT_ACCEPT && !forwards[x] && !heartbeat[x];
          lane_events[x][EV_TRACK_GAP] <= declares_gap[x];
        end
        if (ecc_take && (ecc_lane == 1'(x))) begin
          lane_events[x][EV_TRACK_GAP] <= 1'b1;
        end
      end
    end
  end

endmodule
