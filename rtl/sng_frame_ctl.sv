// Frame controller

module sng_frame_ctl
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned                     DRAIN_SOURCES = 1,
    parameter logic        [DRAIN_SOURCES-1:0] SWEEP_UNITS   = '0,
    // Cycles between epoch advances, a power of two, and tags held; proofs run with fewer
    parameter int unsigned                     EPOCH_CYCLES  = EPOCH_PERIOD,
    parameter int unsigned                     TAG_COUNT     = TAGS
) (
    input logic clk,
    input logic rst_n,

    sng_ctl_if.ctl ctl,
    sng_drain_if.ctl drain[DRAIN_SOURCES],
    sng_pulse_if.dst verdict[LANES],

    sng_track_if.ctl frames,

    sng_stream_if.src verdict_msg,
    sng_pulse_if.dst  trig_sent,

    sng_ecc_ctl_if.unit ecc_ctl
);

  track_to_ctl_t track;
  ctl_to_track_t ctl_state;

  // Exchange frame and slot state with the tracker
  assign track = frames.frames;
  assign frames.slots = ctl_state;

  localparam int unsigned TAG_W_LOCAL = $clog2(TAGS);
  localparam logic [EPOCH_W-1:0] WINDOW_FULL = EPOCH_W'(EPOCHS - 1);
  localparam int unsigned TIMER_W = $clog2(EPOCH_CYCLES);

  typedef enum logic [2:0] {
    TAG_IDLE,
    TAG_OPEN,
    TAG_DRAIN,
    TAG_READY,
    TAG_SEND
  } tag_state_e;

  typedef enum logic {
    PHASE_RECORDS,
    PHASE_UNDO
  } slot_phase_e;

  // Unit reports
  logic        [DRAIN_SOURCES-1:0][             EPOCHS-1:0] unit_busy;
  logic        [DRAIN_SOURCES-1:0]                          unit_inhibit;
  logic        [DRAIN_SOURCES-1:0][            EPOCH_W-1:0] unit_inhibit_epoch;
  logic        [DRAIN_SOURCES-1:0]                          unit_sweep_done;
  logic        [DRAIN_SOURCES-1:0][      SWEEP_TOKEN_W-1:0] unit_sweep_token;
  logic        [        LANES-1:0]                          verdict_valid;
  verdict_t    [        LANES-1:0]                          verdict_data;

  // Epochs
  logic        [      EPOCH_W-1:0]                          epoch_q;
  logic        [      EPOCH_W-1:0]                          oldest_q;
  logic        [      TIMER_W-1:0]                          timer_q;
  logic        [       EPOCHS-1:0]                          busy_all;
  logic        [       EPOCHS-1:0]                          drained;
  logic                                                     window_full;

  // Slots
  slot_state_e [        SLOTS-1:0]                          slot_q;
  slot_phase_e [        SLOTS-1:0]                          phase_q;
  logic        [        SLOTS-1:0][             LANE_W-1:0] slot_lane_q;
  logic        [        SLOTS-1:0][            FRAME_W-1:0] slot_frame_q;
  logic        [        SLOTS-1:0][            EPOCH_W-1:0] slot_wait_q;
  logic        [        SLOTS-1:0]                          release_q;
  logic        [        SLOTS-1:0]                          slot_free;
  logic        [        SLOTS-1:0]                          take_pending;
  logic        [       VENUES-1:0]                          take_judged;
  logic        [       VENUES-1:0]                          take_kill;
  logic                                                     turn_q;
  logic        [       SLOT_W-1:0]                          lowest_free;
  logic        [       SLOT_W-1:0]                          highest_free;
  logic                                                     several_free;

  // Tags
  tag_state_e  [    TAG_COUNT-1:0]                          tag_q;
  logic        [    TAG_COUNT-1:0][FRAME_W-TAG_FRAME_W-1:0] tag_high_q;
  logic        [    TAG_COUNT-1:0]                          tag_verdict_q;
  logic        [    TAG_COUNT-1:0]                          tag_kill_q;
  logic        [    TAG_COUNT-1:0]                          tag_closed_q;
  logic        [    TAG_COUNT-1:0]                          tag_trig_q;
  logic        [    TAG_COUNT-1:0][            EPOCH_W-1:0] tag_wait_q;
  logic        [    TAG_COUNT-1:0]                          tag_ready;
  logic                                                     pick_valid;
  logic        [  TAG_W_LOCAL-1:0]                          pick;
  logic                                                     msg_valid_q;
  logic        [  TAG_W_LOCAL-1:0]                          msg_tag_q;
  logic                                                     msg_kill_q;
  logic                                                     msg_load;
  logic                                                     msg_done;

  // Inhibit and gap sweep
  logic        [       EPOCHS-1:0]                          inhibit_q;
  logic        [       EPOCHS-1:0]                          inhibit_set;
  logic                                                     sweep_q;
  logic                                                     bump_q;
  logic        [SWEEP_TOKEN_W-1:0]                          token_q;
  logic        [DRAIN_SOURCES-1:0]                          done_q;
  logic        [DRAIN_SOURCES-1:0][      SWEEP_TOKEN_W-1:0] seen_q;
  logic                                                     bump_ok;

  for (genvar i = 0; i < DRAIN_SOURCES; i++) begin : g_unit
    assign unit_busy[i] = drain[i].busy;
    assign unit_inhibit[i] = drain[i].inhibit_valid;
    assign unit_inhibit_epoch[i] = drain[i].inhibit_epoch;
    assign unit_sweep_done[i] = drain[i].sweep_done;
    assign unit_sweep_token[i] = drain[i].sweep_token;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign verdict_valid[l] = verdict[l].valid;
    assign verdict_data[l]  = verdict[l].data;
  end

  // Drained: outside the window from the oldest live epoch to the current one
  always_comb begin
    busy_all = '0;
    for (int i = 0; i < DRAIN_SOURCES; i++) begin
      busy_all |= unit_busy[i];
    end
    window_full = EPOCH_W'(epoch_q - oldest_q) == WINDOW_FULL;
    for (int e = 0; e < EPOCHS; e++) begin
      drained[e] = EPOCH_W'(EPOCH_W'(e) - oldest_q) > EPOCH_W'(epoch_q - oldest_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q  <= '0;
      oldest_q <= '0;
      timer_q  <= '0;
    end else begin
      if (timer_q == '1 && !window_full) begin
        epoch_q <= epoch_q + 1'b1;
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
      if (oldest_q != epoch_q && !busy_all[oldest_q]) begin
        oldest_q <= oldest_q + 1'b1;
      end
    end
  end

  // Find the verdict of each reported take, sent with it or arriving now
  always_comb begin
    take_pending = '0;
    for (int v = 0; v < VENUES; v++) begin
      take_judged[v] = track.take[v].verdict;
      take_kill[v]   = track.take[v].kill;
      for (int y = 0; y < LANES; y++) begin
        if (verdict_valid[y] && track.take[v].lane == LANE_W'(y) &&
            verdict_data[y].frame == track.take[v].frame) begin
          take_judged[v] = 1'b1;
          take_kill[v]   = verdict_data[y].kill;
        end
      end
      if (track.take[v].valid) begin
        take_pending[track.take[v].slot] = 1'b1;
      end
    end
  end

  // Offer free slots: two when possible, a lone one to each venue in turn. A slot whose take report is pending
  // still reads free, so it is kept out of the offers.
  always_comb begin
    lowest_free  = '0;
    highest_free = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      slot_free[k] = slot_q[k] == SLOT_FREE && !take_pending[k];
      if (slot_free[k]) begin
        lowest_free = SLOT_W'(k);
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_free[k]) begin
        highest_free = SLOT_W'(k);
      end
    end
    several_free = lowest_free != highest_free;
    ctl_state.offer_slot[0] = lowest_free;
    ctl_state.offer_slot[1] = highest_free;
    ctl_state.offer_valid[0] = several_free || (|slot_free && !turn_q);
    ctl_state.offer_valid[1] = several_free || (|slot_free && turn_q);
  end

  always_ff @(posedge clk) begin
    logic found;
    logic kill;

    if (!rst_n) begin
      slot_q <= {SLOTS{SLOT_FREE}};
      phase_q <= {SLOTS{PHASE_RECORDS}};
      slot_lane_q <= '0;
      slot_frame_q <= '0;
      slot_wait_q <= '0;
      release_q <= '0;
      turn_q <= 1'b0;
    end else begin
      turn_q <= !turn_q;
      release_q <= '0;
      for (int k = 0; k < SLOTS; k++) begin
        found = 1'b0;
        kill  = 1'b0;

        // Take for a new frame, with a verdict of the take cycle or of this one
        for (int v = 0; v < VENUES; v++) begin
          if (track.take[v].valid && track.take[v].slot == SLOT_W'(k)) begin
            slot_q[k] <= SLOT_SPEC;
            slot_lane_q[k] <= track.take[v].lane;
            slot_frame_q[k] <= track.take[v].frame;
            if (take_judged[v]) begin
              found = 1'b1;
              kill  = take_kill[v];
            end
          end
        end

        // Verdict of the owning frame
        if (slot_q[k] == SLOT_SPEC) begin
          for (int y = 0; y < LANES; y++) begin
            if (verdict_valid[y] && slot_lane_q[k] == LANE_W'(y) &&
                verdict_data[y].frame == slot_frame_q[k]) begin
              found = 1'b1;
              kill  = verdict_data[y].kill;
            end
          end
        end

        if (found) begin
          slot_q[k] <= kill ? SLOT_KILL : SLOT_COMMIT;
          phase_q[k] <= PHASE_RECORDS;
          slot_wait_q[k] <= epoch_q;
        end else if (slot_q[k] inside {SLOT_COMMIT, SLOT_KILL} && drained[slot_wait_q[k]]) begin
          // Records have passed leg state, so every undo walk has been requested
          if (phase_q[k] == PHASE_RECORDS) begin
            phase_q[k] <= PHASE_UNDO;
            slot_wait_q[k] <= epoch_q;
          end else begin
            slot_q[k] <= SLOT_FREE;
            release_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // Tags: open, verdict, close, trigger, drain, message
  always_ff @(posedge clk) begin
    int unsigned lane;
    logic [TAG_FRAME_W-1:0] index;

    if (!rst_n) begin
      tag_q <= {TAG_COUNT{TAG_IDLE}};
      tag_high_q <= '0;
      tag_verdict_q <= '0;
      tag_kill_q <= '0;
      tag_closed_q <= '0;
      tag_trig_q <= '0;
      tag_wait_q <= '0;
    end else begin
      for (int t = 0; t < TAG_COUNT; t++) begin
        lane  = 32'(t) / TAG_FRAMES;
        index = TAG_FRAME_W'(t);

        // The open event is a cycle late, so a verdict can arrive with it
        if (track.open[lane] && track.open_frame[lane][TAG_FRAME_W-1:0] == index) begin
          tag_q[t] <= TAG_OPEN;
          tag_high_q[t] <= track.open_frame[lane][FRAME_W-1:TAG_FRAME_W];
          if (verdict_valid[lane] && verdict_data[lane].frame == track.open_frame[lane]) begin
            tag_verdict_q[t] <= 1'b1;
            tag_kill_q[t] <= verdict_data[lane].kill;
          end else begin
            tag_verdict_q[t] <= track.open_verdict[lane];
            tag_kill_q[t] <= track.open_kill[lane];
          end
          tag_closed_q[t] <= 1'b0;
          tag_trig_q[t]   <= 1'b0;
        end else begin
          if (verdict_valid[lane] && tag_q[t] == TAG_OPEN && !tag_verdict_q[t] &&
              verdict_data[lane].frame == {tag_high_q[t], index}) begin
            tag_verdict_q[t] <= 1'b1;
            tag_kill_q[t] <= verdict_data[lane].kill;
          end
          if (track.close[lane] && track.close_frame[lane][TAG_FRAME_W-1:0] == index) begin
            tag_closed_q[t] <= 1'b1;
          end
          if (trig_sent.valid && trig_sent.data == TAG_W'(t)) begin
            tag_trig_q[t] <= 1'b1;
          end

          case (tag_q[t])
            TAG_OPEN: begin
              if (tag_verdict_q[t] && tag_closed_q[t]) begin
                tag_q[t] <= TAG_DRAIN;
                tag_wait_q[t] <= epoch_q;
              end
            end
            TAG_DRAIN: begin
              if (drained[tag_wait_q[t]] && !(trig_sent.valid && trig_sent.data == TAG_W'(t))) begin
                tag_q[t] <= tag_trig_q[t] ? TAG_READY : TAG_IDLE;
              end
            end
            TAG_READY: begin
              if (msg_load && pick == TAG_W_LOCAL'(t)) begin
                tag_q[t] <= TAG_SEND;
              end
            end
            TAG_SEND: begin
              if (msg_done) begin
                tag_q[t] <= TAG_IDLE;
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  always_comb begin
    ctl_state.tag_busy = '0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      ctl_state.tag_busy[t/TAG_FRAMES][t%TAG_FRAMES] = tag_q[t] != TAG_IDLE;
      tag_ready[t] = tag_q[t] == TAG_READY;
    end
  end

  // Pick the lowest ready tag for the message register
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int t = TAG_COUNT - 1; t >= 0; t--) begin
      if (tag_ready[t]) begin
        pick_valid = 1'b1;
        pick = TAG_W_LOCAL'(t);
      end
    end
  end

  assign msg_done = msg_valid_q && verdict_msg.ready;
  assign msg_load = pick_valid && (!msg_valid_q || verdict_msg.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_valid_q <= 1'b0;
      msg_tag_q   <= '0;
      msg_kill_q  <= 1'b0;
    end else if (msg_load) begin
      msg_valid_q <= 1'b1;
      msg_tag_q   <= pick;
      msg_kill_q  <= tag_kill_q[pick];
    end else if (msg_done) begin
      msg_valid_q <= 1'b0;
    end
  end

  always_comb begin
    verdict_msg.valid = msg_valid_q;
    verdict_msg.data = '0;
    verdict_msg.data.kind = msg_kill_q ? MSG_KILL : MSG_COMMIT;
    verdict_msg.data.tag = TAG_W'(msg_tag_q);
    verdict_msg.data.side = SIDE_BUY;
  end

  // Inhibit until a freshness-loss epoch drains
  always_comb begin
    inhibit_set = '0;
    for (int i = 0; i < DRAIN_SOURCES; i++) begin
      if (unit_inhibit[i]) begin
        inhibit_set[unit_inhibit_epoch[i]] = 1'b1;
      end
    end
  end

  // A new token is not issued while a slice may still sweep under the same value
  always_comb begin
    bump_ok = 1'b1;
    for (int i = 0; i < DRAIN_SOURCES; i++) begin
      if (SWEEP_UNITS[i] && SWEEP_TOKEN_W'(token_q - seen_q[i]) == '1) begin
        bump_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic all_done;

    if (!rst_n) begin
      inhibit_q <= '0;
      sweep_q <= 1'b0;
      bump_q <= 1'b0;
      token_q <= '0;
      done_q <= '0;
      seen_q <= '0;
    end else begin
      inhibit_q <= (inhibit_q & ~drained) | inhibit_set;

      for (int i = 0; i < DRAIN_SOURCES; i++) begin
        if (SWEEP_UNITS[i] && unit_sweep_done[i]) begin
          seen_q[i] <= token_q;
        end
      end

      if (track.gap) begin
        sweep_q <= 1'b1;
        bump_q  <= 1'b1;
        done_q  <= '0;
      end else if (bump_q) begin
        if (bump_ok) begin
          token_q <= token_q + 1'b1;
          bump_q  <= 1'b0;
        end
      end else if (sweep_q) begin
        all_done = 1'b1;
        for (int i = 0; i < DRAIN_SOURCES; i++) begin
          if (SWEEP_UNITS[i] && unit_sweep_done[i] && unit_sweep_token[i] == token_q) begin
            done_q[i] <= 1'b1;
          end else if (SWEEP_UNITS[i] && !done_q[i]) begin
            all_done = 1'b0;
          end
        end
        if (all_done) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  // Broadcast
  assign ctl.slot_state = slot_q;
  assign ctl.slot_release = release_q;
  assign ctl.epoch = epoch_q;
  assign ctl.drained = drained;
  assign ctl.inhibit = |inhibit_q || sweep_q || ecc_ctl.inhibit;
  assign ctl.gap_sweep = sweep_q;
  assign ctl.sweep_token = token_q;

endmodule
