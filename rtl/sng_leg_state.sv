// Leg state and sanity filter

module sng_leg_state
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
#(
    parameter int unsigned LEGS = LEGS_PER_SLICE
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  cfg_t                                      cfg,
           sng_ctl_if.unit                            ctl,
           sng_stream_if.dst                          rec_in,
           sng_stream_if.src                          walk_out,
           sng_pulse_if.dst                           gap_in,
           sng_host_if.unit                           host,
           sng_leg_read_if.slice                      scrub,
           sng_drain_if.unit                          drain,
           sng_ecc_if.unit                            ecc,
           sng_stream_if.src                          ecc_gap,
    output logic                 [EV_SLICE_COUNT-1:0] events,
    output logic                                      init_done
);

  // Gap requests queued, and cycles the inhibit is held after one is taken
  localparam int unsigned GAP_DEPTH = 4;
  localparam int unsigned GAP_PTR_W = $clog2(GAP_DEPTH);
  localparam int unsigned GAP_CNT_W = $clog2(GAP_DEPTH + 1);
  localparam int unsigned GAP_TAIL = 4;
  localparam int unsigned GAP_TAIL_W = $clog2(GAP_TAIL + 1);

  leg_rec_t                          rec;
  gap_note_t                         note;
  host_req_t                         host_req;
  slot_state_e  [         SLOTS-1:0] last_slot_state;

  // Init sweep
  logic                              init_q;
  logic         [         LEG_W-1:0] init_leg_q;

  // Memories
  logic                              state_rd_en;
  logic         [         LEG_W-1:0] state_rd_addr;
  logic         [LEG_WORD_CODE_W-1:0] state_rd_data;
  logic                              state_wr_en;
  logic         [         LEG_W-1:0] state_wr_addr;
  logic         [LEG_WORD_CODE_W-1:0] state_wr_data;
  logic         [LEG_WORD_CODE_W-1:0] state_code;
  logic                              cfg_en;
  logic                              cfg_we;
  logic         [         LEG_W-1:0] cfg_addr;
  logic         [      LEG_ROW_W-1:0] cfg_wr_data;
  logic         [      LEG_ROW_W-1:0] cfg_rd_data;
  logic         [   ECC_FLIP_W-1:0] state_flip_mask;
  logic                              row_write;
  leg_cfg_t                          leg_cfg;

  // Errors and lost records
  logic                              dirty;
  logic                              hold;
  logic                              state_error;
  logic                              state_bad;
  logic                              cfg_error;
  logic                              cfg_bad;
  logic                              basis_error;
  logic                              basis_bad;
  logic                              basis_quiet;
  logic                              rec_lost;
  logic                              lost_taken;
  logic                              gap_room;
  logic                              lost_room;
  logic         [    GAP_CNT_W-1:0] records_in_flight;
  logic                              gap_push;
  ecc_gap_t                          gap_push_data;
  ecc_gap_t                          gap_queue_q    [GAP_DEPTH];
  logic         [    GAP_PTR_W-1:0] gap_rd_q;
  logic         [    GAP_PTR_W-1:0] gap_wr_q;
  logic         [    GAP_CNT_W-1:0] gap_count_q;
  logic                              gap_pop;
  logic         [  GAP_TAIL_W-1:0] gap_tail_q;
  logic                              ecc_inhibit;
  stage_op_t                         replay_op;

  // Speculation buffer
  logic                              issue_hit;
  logic                              issue_open;
  logic         [        SLOT_W-1:0] issue_slot;
  logic                              scan_hit;
  logic         [        SPEC_W-1:0] scan_index;
  logic         [         LEG_W-1:0] host_leg;
  logic                              host_hit;
  logic                              stage_hit;
  logic                              stage_pending;
  logic         [        SPEC_W-1:0] stage_index;
  logic         [        SPEC_W-1:0] read_index;
  leg_word_t                         entry_word;
  logic                              entry_walked;
  logic                              stage_walked;
  logic                              stage_went_stale;
  logic         [        SLOT_W-1:0] entry_slot;
  logic         [         TAG_W-1:0] entry_tag;
  logic                              resolve_valid;
  logic         [        SPEC_W-1:0] resolve_index;
  logic         [         LEG_W-1:0] resolve_leg;
  logic                              resolve_kill;
  logic         [  SPEC_ENTRIES-1:0] entry_valid;
  logic         [    SPEC_CNT_W-1:0] entry_count;
  logic                              revisit_any;
  logic         [        EPOCHS-1:0] entry_busy;
  logic                              buf_free_valid;
  logic                              buf_pending_valid;
  logic                              buf_release_valid;
  logic         [        SPEC_W-1:0] buf_release_index;
  logic                              buf_revisit_valid;

  // Scanner
  logic         [        TIME_W-1:0] now;
  logic         [         LEG_W-1:0] scan_leg;
  logic                              scan_advance;
  logic                              sweep_active;
  logic                              sweep_settled;
  logic         [   GAP_EPOCH_W-1:0] channel_epoch;

  // Issue
  logic                              rec_bad_leg;
  logic                              grant_res;
  logic                              issue_valid;
  read_stage_t                       issue;

  // Read and write stages
  logic                              s1_valid;
  read_stage_t                       s1;
  logic                              s2_valid;
  write_stage_t                      s2;
  stage_op_t                         read_op;
  stage_op_t                         write_op;

  // Walk requests
  logic                              push;
  walk_slot_t                        push_slot;
  logic         [       EPOCH_W-1:0] push_epoch;
  logic         [    WALK_CNT_W-1:0] walk_count;
  logic         [        EPOCHS-1:0] queue_busy;

  logic         [EV_SLICE_COUNT-1:0] events_d;
  logic                              stale_store;
  leg_view_t                         view_effective;
  logic                              unused;


  assign rec       = rec_in.data;
  assign note      = gap_in.data;
  assign host_req  = host.req;
  assign init_done = init_q;
  assign unused    = ^{cfg, s1, leg_cfg, state_flip_mask, replay_op};

  // Sweep the memories after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q     <= 1'b0;
      init_leg_q <= '0;
    end else if (!init_q) begin
      init_leg_q <= init_leg_q + 1'b1;
      if (init_leg_q == LEG_W'(LEGS - 1)) begin
        init_q <= 1'b1;
      end
    end
  end

  // Keep the slot states of the cycle before. Resolution and the stall checks of a killed record use them,
  // so that no ready output follows a slot state input within the cycle. A verdict then takes effect there a
  // cycle later, which is safe because a slot stays at its verdict until the slice has drained it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_slot_state <= {SLOTS{SLOT_FREE}};
    end else begin
      last_slot_state <= ctl.slot_state;
    end
  end

  sng_ram_1r1w #(
      .DEPTH(LEGS),
      .WIDTH(LEG_WORD_CODE_W)
  ) u_state (
      .clk    (clk),
      .rd_en  (state_rd_en),
      .rd_addr(state_rd_addr),
      .rd_data(state_rd_data),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data)
  );

  sng_ram_1rw #(
      .DEPTH(LEGS),
      .WIDTH(LEG_ROW_W)
  ) u_config (
      .clk    (clk),
      .en     (cfg_en),
      .we     (cfg_we),
      .addr   (cfg_addr),
      .wr_data(cfg_wr_data),
      .rd_data(cfg_rd_data)
  );

  sng_spec_buffer u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_state        (last_slot_state),
      .issue_leg         (rec.leg),
      .issue_hit         (issue_hit),
      .issue_open        (issue_open),
      .issue_slot        (issue_slot),
      .scan_leg          (scan_leg),
      .scan_hit          (scan_hit),
      .scan_index        (scan_index),
      .host_leg          (host_leg),
      .host_hit          (host_hit),
      .stage_load        (issue_valid && !dirty),
      .stage_next_leg    (issue.leg),
      .stage_leg         (s1.leg),
      .stage_hit         (stage_hit),
      .stage_pending     (stage_pending),
      .stage_index       (stage_index),
      .read_index        (read_index),
      .read_word         (entry_word),
      .read_walked       (entry_walked),
      .stage_entry_index (s2.entry),
      .stage_walked      (stage_walked),
      .stage_went_stale  (stage_went_stale),
      .read_slot         (entry_slot),
      .read_tag          (entry_tag),
      .resolve_valid     (resolve_valid),
      .resolve_index     (resolve_index),
      .resolve_leg       (resolve_leg),
      .resolve_kill      (resolve_kill),
      .resolve_issue     (grant_res),
      .write_valid       (s2_valid && s2.entry_write),
      .write_alloc       (s2.alloc),
      .write_index       (s2.entry),
      .write_leg         (s2.leg),
      .write_slot        (s2.order.slot),
      .write_epoch       (s2.order.epoch),
      .write_tag         (s2.order.tag),
      .write_word        (s2.next),
      .write_walked      (s2.walk),
      .write_went_stale  (s2.went_stale),
      .free_valid        (buf_free_valid),
      .free_index        (s2.entry),
      .pending_valid     (buf_pending_valid),
      .pending_index     (s2.entry),
      .release_valid     (buf_release_valid),
      .release_index     (buf_release_index),
      .revisit_valid     (buf_revisit_valid),
      .revisit_index     (scan_index),
      .valid_mask        (entry_valid),
      .count             (entry_count),
      .revisit_any       (revisit_any),
      .busy              (entry_busy)
  );

  sng_stale_scanner #(
      .LEGS(LEGS)
  ) u_scanner (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (init_q),
      .time_prescale(cfg.time_prescale),
      .now          (now),
      .scan_leg     (scan_leg),
      .advance      (scan_advance),
      .gap_sweep    (ctl.gap_sweep),
      .gap_token    (ctl.sweep_token),
      .settled      (sweep_settled),
      .sweep_active (sweep_active),
      .sweep_done   (drain.sweep_done),
      .sweep_token  (drain.sweep_token),
      .stamp_valid  (rec_in.valid && rec_in.ready),
      .stamp_channel({rec.venue_onehot[1], rec.body.channel[CHAN_W-1:0]}),
      .stamp_epoch  (rec.gap_epoch),
      .note_valid   (gap_in.valid),
      .note_channel (note.channel),
      .note_epoch   (note.epoch),
      .read_channel ({leg_cfg.venue, leg_cfg.channel}),
      .read_epoch   (channel_epoch)
  );

  // Pick one operation a cycle
  sng_leg_issue #(
      .LEGS(LEGS)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (init_q),
      .slot_state     (ctl.slot_state),
      .last_slot_state(last_slot_state),
      .dirty          (dirty),
      .stall          (hold || row_write),
      .rec_valid      (rec_in.valid),
      .rec            (rec),
      .rec_ready      (rec_in.ready),
      .rec_bad_leg    (rec_bad_leg),
      .rec_lost       (rec_lost),
      .gap_room       (gap_room),
      .lost_room      (lost_room),
      .issue_slot     (issue_slot),
      .issue_hit      (issue_hit),
      .issue_open     (issue_open),
      .entry_count    (entry_count),
      .resolve_valid  (resolve_valid),
      .resolve_index  (resolve_index),
      .resolve_leg    (resolve_leg),
      .resolve_kill   (resolve_kill),
      .grant_res      (grant_res),
      .host_valid     (host.req_valid),
      .host_req       (host_req),
      .host_ready     (host.req_ready),
      .host_answer    (host.rsp_valid),
      .host_leg       (host_leg),
      .host_hit       (host_hit),
      .read_valid     (scrub.req_valid),
      .read_leg       (scrub.req_leg),
      .read_ready     (scrub.req_ready),
      .scan_leg       (scan_leg),
      .scan_hit       (scan_hit),
      .sweep_active   (sweep_active),
      .scan_advance   (scan_advance),
      .revisit_valid  (buf_revisit_valid),
      .walk_count     (walk_count),
      .read_op        (read_op),
      .write_op       (write_op),
      .issue_valid    (issue_valid),
      .issue          (issue),
      .replay_op      (replay_op)
  );

  // Encode the state word written. A write of the configuration row takes the port in a cycle without an
  // issue, and an armed host write flips the chosen bits of its code word.
  assign row_write       = s2_valid && s2.row_write;
  assign state_flip_mask = ecc_flip_mask(s2.flip);

  sng_secded_enc #(
      .DATA_W(LEG_STATE_DATA_W)
  ) u_state_enc (
      .data(s2.next),
      .code(state_code)
  );

  // Read both memories at issue, sweep them after reset
  always_comb begin
    state_rd_en   = issue_valid;
    state_rd_addr = issue.leg;
    cfg_en        = issue_valid || row_write;
    cfg_we        = row_write;
    cfg_addr      = row_write ? s2.leg : issue.leg;
    cfg_wr_data   = s2.row;
    state_wr_en   = s2_valid && s2.mem_write;
    state_wr_addr = s2.leg;
    state_wr_data = state_code ^ state_flip_mask[LEG_WORD_CODE_W-1:0];
    if (!init_q) begin
      state_rd_en   = 1'b0;
      state_wr_en   = 1'b1;
      state_wr_addr = init_leg_q;
      state_wr_data = '0;
      cfg_en        = 1'b1;
      cfg_we        = 1'b1;
      cfg_addr      = init_leg_q;
      cfg_wr_data   = '0;
    end
  end

  sng_leg_pipe u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_state   (ctl.slot_state),
      .issue_valid  (issue_valid),
      .issue        (issue),
      .ram_code     (state_rd_data),
      .row_code     (cfg_rd_data),
      .leg_cfg      (leg_cfg),
      .dirty        (dirty),
      .hold         (hold),
      .state_error  (state_error),
      .state_bad    (state_bad),
      .cfg_error    (cfg_error),
      .cfg_bad      (cfg_bad),
      .basis_error  (basis_error),
      .basis_bad    (basis_bad),
      .basis_quiet  (basis_quiet),
      .stage_hit    (stage_hit),
      .stage_pending(stage_pending),
      .stage_index  (stage_index),
      .read_index   (read_index),
      .entry_word   (entry_word),
      .entry_walked (entry_walked),
      .entry_slot   (entry_slot),
      .entry_tag    (entry_tag),
      .entry_valid  (entry_valid),
      .now          (now),
      .channel_epoch(channel_epoch),
      .read_valid   (s1_valid),
      .read_stage   (s1),
      .write_valid  (s2_valid),
      .write_stage  (s2)
  );

  // Show the stages to issue
  always_comb begin
    read_op.valid  = s1_valid;
    read_op.op     = s1.op;
    read_op.leg    = s1.leg;
    read_op.touch  = s1.touch;
    read_op.order  = s1.order;
    write_op.valid = s2_valid;
    write_op.op    = s2.op;
    write_op.leg   = s2.leg;
    write_op.touch = s2.touch;
    write_op.order = s2.order;
  end

  sng_leg_walk_build u_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_open    (scrub.pass_open),
      .pass         (scrub.pass),
      .write_valid  (s2_valid),
      .write_stage  (s2),
      .stage_walked (stage_walked),
      .epoch        (ctl.epoch),
      .push         (push),
      .push_slot    (push_slot),
      .push_epoch   (push_epoch),
      .pending_valid(buf_pending_valid),
      .free_valid   (buf_free_valid)
  );

  // Queue walk requests for the engine
  sng_leg_walk_queue u_walks (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (push),
      .push_slot    (push_slot),
      .walk_out     (walk_out),
      .count        (walk_count),
      .release_valid(buf_release_valid),
      .release_index(buf_release_index),
      .busy         (queue_busy)
  );

  // Report work held per epoch
  always_comb begin
    drain.busy = entry_busy | queue_busy;
    if (replay_op.valid && replay_op.op == OP_RECORD) begin
      drain.busy[replay_op.order.epoch] = 1'b1;
    end
    if (s1_valid && s1.op == OP_RECORD) begin
      drain.busy[s1.order.epoch] = 1'b1;
    end
    if (s2_valid && s2.op == OP_RECORD) begin
      drain.busy[s2.order.epoch] = 1'b1;
    end
  end

  // Hold triggers while a loss of freshness travels, while a lost record's gap request waits and until
  // the tracker's own gap inhibit is in force, and wherever a word is uncorrectable. The current epoch
  // is the newest, so it also covers a walk's epoch in the same cycle.
  assign ecc_inhibit = state_bad || cfg_bad || (basis_bad && !basis_quiet) || lost_taken || gap_push ||
      gap_count_q != '0 || gap_tail_q != '0;
  assign drain.inhibit_valid = (push && s2.change == FRESH_LOSS) || ecc_inhibit;
  assign drain.inhibit_epoch = ecc_inhibit ? ctl.epoch : push_epoch;

  // Finish a sweep once no scan, commit or undo is in flight and every skipped leg was revisited
  assign sweep_settled = !revisit_any &&
      !(replay_op.valid && (replay_op.op == OP_SCAN || replay_op.op == OP_COMMIT ||
        replay_op.op == OP_UNDO)) &&
      !(s1_valid && (s1.op == OP_SCAN || s1.op == OP_COMMIT || s1.op == OP_UNDO)) &&
      !(s2_valid && (s2.op == OP_SCAN || s2.op == OP_COMMIT || s2.op == OP_UNDO));

  // Find a store of a word whose stale flag is new, set by the filter or by a record of the committed entry.
  // A host write stores the host's word, a commit of an uncorrectable configuration stores its entry as
  // buffered, and an undo stores the committed word, so the entry's flag counts at a commit only.
  assign stale_store = s2_valid && s2.mem_write && s2.op != OP_HOST && s2.next.stale &&
      (s2.went_stale || (s2.op == OP_COMMIT && stage_went_stale));

  // Count events
  always_comb begin
    events_d = '0;
    if (rec_in.valid && rec_in.ready && rec_bad_leg) begin
      events_d[EV_SLICE_CHANNEL] = 1'b1;
    end
    if (lost_taken) begin
      events_d[EV_SLICE_ECC_DROP] = 1'b1;
    end
    if (s2_valid && s2.op == OP_RECORD) begin
      case (s2.verdict)
        FILTER_CHANNEL: events_d[EV_SLICE_CHANNEL] = 1'b1;
        FILTER_KILLED:  events_d[EV_SLICE_KILLED] = 1'b1;
        FILTER_SUSPECT: events_d[EV_SLICE_SUSPECT] = 1'b1;
        FILTER_NO_REF:  events_d[EV_SLICE_NO_REFERENCE] = 1'b1;
        FILTER_ZERO:    events_d[EV_SLICE_ZERO] = 1'b1;
        FILTER_CROSSED: events_d[EV_SLICE_CROSSED] = 1'b1;
        FILTER_BAND:    events_d[EV_SLICE_BAND] = 1'b1;
        FILTER_ECC:     events_d[EV_SLICE_ECC_DROP] = 1'b1;
        FILTER_RANGE:   events_d[EV_SLICE_RANGE] = 1'b1;
        default: begin
        end
      endcase
    end
    if (stale_store) begin
      events_d[EV_SLICE_STALE] = 1'b1;
    end
    if (push && s2.kind == WALK_UNDO) begin
      events_d[EV_SLICE_UNDO] = 1'b1;
    end
  end

  // Register the outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events          <= '0;
      host.rsp_valid  <= 1'b0;
      scrub.rsp_valid <= 1'b0;
    end else begin
      events          <= events_d;
      host.rsp_valid  <= s2_valid && s2.op == OP_HOST;
      scrub.rsp_valid <= s2_valid && s2.op == OP_READ;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2.op == OP_HOST) begin
      host.rsp.error     <= s2.error;
      host.rsp.ecc_error <= s2.ecc_error;
      host.rsp.rdata     <= s2.rdata;
    end
    if (s2_valid && s2.op == OP_READ) begin
      scrub.rsp <= view_effective;
    end
  end

  // Return effective prices to the scrubber, 0 for a leg without a price
  always_comb begin
    view_effective = s2.view;
    if (!s2.view_priced || s2.view.ecc_bad) begin
      view_effective.bid = '0;
      view_effective.ask = '0;
    end else begin
      view_effective.bid = s2.view.bid - s2.basis;
      view_effective.ask = s2.view.ask - s2.basis;
    end
  end

  // Report the errors of the held operation
  always_comb begin
    ecc.report                  = '0;
    ecc.report[0].valid         = state_error || state_bad;
    ecc.report[0].uncorrectable = state_bad;
    ecc.report[0].mem           = ECC_MEM_LEG_STATE;
    ecc.report[0].addr          = ECC_ADDR_W'(s1.leg);
    ecc.report[1].valid         = cfg_error || cfg_bad;
    ecc.report[1].uncorrectable = cfg_bad;
    ecc.report[1].mem           = ECC_MEM_LEG_CONFIG;
    ecc.report[1].addr          = ECC_ADDR_W'(s1.leg);
    ecc.report[2].valid         = basis_error || basis_bad;
    ecc.report[2].uncorrectable = basis_bad;
    ecc.report[2].count_only    = basis_quiet;
    ecc.report[2].mem           = ECC_MEM_LEG_BASIS;
    ecc.report[2].addr          = ECC_ADDR_W'(s1.leg);
  end

  // Queue a gap request for every lost record. Records issue only while the queue has room for all
  // records in the pipeline, and a lost record at the input waits for a cycle without a dropped one.
  assign records_in_flight = GAP_CNT_W'(s1_valid && s1.op == OP_RECORD) +
      GAP_CNT_W'(s2_valid && s2.op == OP_RECORD);
  assign gap_room  = 32'(gap_count_q) + 32'(records_in_flight) < GAP_DEPTH;
  assign lost_room = gap_room && !(s2_valid && s2.ecc_drop);
  assign lost_taken = rec_in.valid && rec_in.ready && rec_lost;

  always_comb begin
    gap_push      = lost_taken || (s2_valid && s2.ecc_drop);
    gap_push_data = s2.gap;
    if (lost_taken) begin
      gap_push_data.venue   = rec.venue_onehot[1];
      gap_push_data.channel = rec.body.channel[CHAN_W-1:0];
      gap_push_data.lane    = rec.order.tag[TAG_W-1-:LANE_W];
    end
  end

  assign ecc_gap.valid = gap_count_q != '0;
  assign ecc_gap.data  = gap_queue_q[gap_rd_q];
  assign gap_pop       = ecc_gap.valid && ecc_gap.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_rd_q    <= '0;
      gap_wr_q    <= '0;
      gap_count_q <= '0;
      gap_tail_q  <= '0;
    end else begin
      if (gap_push) begin
        gap_wr_q <= gap_wr_q + 1'b1;
      end
      if (gap_pop) begin
        gap_rd_q <= gap_rd_q + 1'b1;
      end
      gap_count_q <= gap_count_q + GAP_CNT_W'(gap_push) - GAP_CNT_W'(gap_pop);
      if (gap_pop) begin
        gap_tail_q <= GAP_TAIL_W'(GAP_TAIL);
      end else if (gap_tail_q != '0) begin
        gap_tail_q <= gap_tail_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gap_push) begin
      gap_queue_q[gap_wr_q] <= gap_push_data;
    end
  end

endmodule
