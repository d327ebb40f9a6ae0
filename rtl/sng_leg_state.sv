// Leg state and sanity filter

module sng_leg_state
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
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
    output logic                 [EV_SLICE_COUNT-1:0] events,
    output logic                                      init_done
);

  localparam int unsigned SCAN_PERIOD = 16;
  localparam int unsigned SCAN_PERIOD_W = $clog2(SCAN_PERIOD);
  localparam int unsigned STARVE_W = 4;

  leg_rec_t                           rec;
  gap_note_t                          note;
  host_req_t                          host_req;

  // Init sweep
  logic                               init_q;
  logic          [         LEG_W-1:0] init_leg_q;

  // Memories
  logic                               state_rd_en;
  logic          [         LEG_W-1:0] state_rd_addr;
  logic          [    LEG_WORD_W-1:0] state_rd_data;
  logic                               state_wr_en;
  logic          [         LEG_W-1:0] state_wr_addr;
  logic          [    LEG_WORD_W-1:0] state_wr_data;
  logic                               cfg_en;
  logic                               cfg_we;
  logic          [         LEG_W-1:0] cfg_addr;
  logic          [     LEG_CFG_W-1:0] cfg_wr_data;
  logic          [     LEG_CFG_W-1:0] cfg_rd_data;

  // Speculation buffer
  logic                               issue_hit;
  logic                               issue_open;
  logic          [        SLOT_W-1:0] issue_slot;
  logic                               scan_hit;
  logic          [        SPEC_W-1:0] scan_index;
  logic                               stage_hit;
  logic          [        SPEC_W-1:0] stage_index;
  logic          [        SPEC_W-1:0] read_index;
  leg_word_t                          entry_word;
  logic                               entry_walked;
  logic                               stage_walked;
  logic          [        SLOT_W-1:0] entry_slot;
  logic          [         TAG_W-1:0] entry_tag;
  logic                               resolve_valid;
  logic          [        SPEC_W-1:0] resolve_index;
  logic          [         LEG_W-1:0] resolve_leg;
  logic                               resolve_kill;
  logic          [  SPEC_ENTRIES-1:0] entry_valid;
  logic          [    SPEC_CNT_W-1:0] entry_count;
  logic                               revisit_any;
  logic          [        EPOCHS-1:0] entry_busy;
  logic                               buf_free_valid;
  logic                               buf_pending_valid;
  logic                               buf_release_valid;
  logic          [        SPEC_W-1:0] buf_release_index;
  logic                               buf_revisit_valid;

  // Scanner
  logic          [        TIME_W-1:0] now;
  logic          [         LEG_W-1:0] scan_leg;
  logic                               scan_advance;
  logic                               sweep_active;
  logic                               sweep_settled;
  logic          [   GAP_EPOCH_W-1:0] channel_epoch;
  logic          [ SCAN_PERIOD_W-1:0] scan_timer_q;
  logic          [               1:0] scan_tickets_q;
  logic                               scan_ticket;

  // Issue stage
  logic                               rec_killed;
  logic                               rec_bad_leg;
  logic                               rec_conflict;
  logic                               s1_live;
  logic                               s1_blocks;
  logic                               s2_blocks;
  logic                               s2_live;
  logic                               res_conflict;
  logic                               host_conflict;
  logic                               scan_conflict;
  logic                               rec_blocked;
  logic                               rec_full;
  logic                               credit_ok;
  logic                               host_is_cfg;
  logic                               host_is_state;
  logic                               host_error;
  logic                               host_state_write;
  logic          [         LEG_W-1:0] host_leg;
  logic                               host_wait_conflict;
  logic                               read_bad_leg;
  logic                               cand_rec;
  logic                               cand_res;
  logic                               cand_host;
  logic                               cand_read;
  logic                               cand_scan;
  logic                               scan_skip;
  logic                               grant_rec;
  logic                               grant_res;
  logic                               grant_host;
  logic                               grant_read;
  logic                               grant_scan;
  logic                               grant_any;
  logic          [      STARVE_W-1:0] host_wait_q;
  logic          [      STARVE_W-1:0] read_wait_q;
  logic                               issue_touch;
  leg_op_e                            issue_op;
  logic          [         LEG_W-1:0] issue_leg;
  logic          [               1:0] spec_in_flight;

  // Read stage
  logic                               s1_valid_q;
  leg_op_e                            s1_op_q;
  logic          [         LEG_W-1:0] s1_leg_q;
  logic                               s1_touch_q;
  logic                               s1_killed_q;
  rec_body_t                          s1_body_q;
  logic          [        VENUES-1:0] s1_venue_q;
  logic          [   GAP_EPOCH_W-1:0] s1_stamp_q;
  order_t                             s1_order_q;
  logic          [        SPEC_W-1:0] s1_entry_q;
  logic                               s1_host_error_q;
  logic                               s1_host_cfg_q;
  logic                               s1_host_write_q;
  logic                               s1_host_all_q;
  logic          [    LEG_WORD_W-1:0] s1_host_data_q;
  logic                               s1_read_bad_q;
  leg_word_t                          ram_word;
  leg_cfg_t                           leg_cfg;
  logic                               forward_mem;
  logic                               forward_entry;
  logic                               last_hit;
  leg_word_t                          committed;
  leg_word_t                          host_word;
  leg_word_t                          host_given;
  leg_word_t                          base;
  leg_word_t                          prior;
  filter_e                            verdict;
  logic                               drop;
  leg_word_t                          next;
  fresh_change_e                      change;
  logic signed   [       DELTA_W-1:0] d_bid;
  logic signed   [       DELTA_W-1:0] d_ask;
  logic                               went_stale;
  logic                               spec_effective;
  logic                               rec_hit;
  logic          [        SPEC_W-1:0] rec_index;
  logic          [  SPEC_ENTRIES-1:0] taken;
  logic          [        SPEC_W-1:0] free_index;
  logic                               s1_mem_write;
  logic                               s1_entry_write;
  logic                               s1_walk;
  walk_kind_e                         s1_kind;

  // Write stage
  logic                               s2_valid_q;
  leg_op_e                            s2_op_q;
  logic          [         LEG_W-1:0] s2_leg_q;
  logic                               s2_touch_q;
  leg_word_t                          s2_next_q;
  logic                               s2_mem_write_q;
  logic                               s2_entry_write_q;
  logic                               s2_alloc_q;
  logic          [        SPEC_W-1:0] s2_entry_q;
  logic                               s2_walk_q;
  walk_kind_e                         s2_kind_q;
  fresh_change_e                      s2_change_q;
  logic signed   [       DELTA_W-1:0] s2_d_bid_q;
  logic signed   [       DELTA_W-1:0] s2_d_ask_q;
  list_ptr_t     [               1:0] s2_list_q;
  order_t                             s2_order_q;
  logic          [        SLOT_W-1:0] s2_entry_slot_q;
  logic          [         TAG_W-1:0] s2_entry_tag_q;
  filter_e                            s2_verdict_q;
  logic                               s2_went_stale_q;
  logic          [   HOST_DATA_W-1:0] s2_rdata_q;
  logic                               s2_error_q;
  leg_view_t                          s2_view_q;
  logic                               push;
  walk_slot_t                         push_slot;
  logic          [       EPOCH_W-1:0] push_epoch;

  // Last memory write, for the read that raced it
  logic                               last_valid_q;
  logic          [         LEG_W-1:0] last_leg_q;
  leg_word_t                          last_word_q;

  // Walk queue
  logic          [    WALK_CNT_W-1:0] walk_count;
  logic          [        EPOCHS-1:0] queue_busy;

  logic          [EV_SLICE_COUNT-1:0] events_d;
  logic                               unused;

  assign rec       = rec_in.data;
  assign note      = gap_in.data;
  assign host_req  = host.req;
  assign init_done = init_q;
  assign unused    = ^{cfg, host_given};

  // Sweep the memories after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q     <= 1'b0;
      init_leg_q <= '0;
    end else if (!init_q) begin
      init_leg_q <= init_leg_q + 1'b1;
      if (init_leg_q == LEG_W'(LEGS_PER_SLICE - 1)) begin
        init_q <= 1'b1;
      end
    end
  end

  sng_ram_1r1w #(
      .DEPTH(LEGS_PER_SLICE),
      .WIDTH(LEG_WORD_W)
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
      .DEPTH(LEGS_PER_SLICE),
      .WIDTH(LEG_CFG_W)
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
      .slot_state        (ctl.slot_state),
      .issue_leg         (rec.leg),
      .issue_hit         (issue_hit),
      .issue_open        (issue_open),
      .issue_slot        (issue_slot),
      .scan_leg          (scan_leg),
      .scan_hit          (scan_hit),
      .scan_index        (scan_index),
      .stage_leg         (s1_leg_q),
      .stage_hit         (stage_hit),
      .stage_index       (stage_index),
      .read_index        (read_index),
      .read_word         (entry_word),
      .read_walked       (entry_walked),
      .stage_walked_index(s2_entry_q),
      .stage_walked      (stage_walked),
      .read_slot         (entry_slot),
      .read_tag          (entry_tag),
      .resolve_valid     (resolve_valid),
      .resolve_index     (resolve_index),
      .resolve_leg       (resolve_leg),
      .resolve_kill      (resolve_kill),
      .resolve_issue     (grant_res),
      .write_valid       (s2_valid_q && s2_entry_write_q),
      .write_alloc       (s2_alloc_q),
      .write_index       (s2_entry_q),
      .write_leg         (s2_leg_q),
      .write_slot        (s2_order_q.slot),
      .write_epoch       (s2_order_q.epoch),
      .write_tag         (s2_order_q.tag),
      .write_word        (s2_next_q),
      .write_walked      (s2_walk_q),
      .free_valid        (buf_free_valid),
      .free_index        (s2_entry_q),
      .pending_valid     (buf_pending_valid),
      .pending_index     (s2_entry_q),
      .release_valid     (buf_release_valid),
      .release_index     (buf_release_index),
      .revisit_valid     (buf_revisit_valid),
      .revisit_index     (scan_index),
      .valid_mask        (entry_valid),
      .count             (entry_count),
      .revisit_any       (revisit_any),
      .busy              (entry_busy)
  );

  sng_stale_scanner u_scanner (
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

  // Hand out one scan ticket every 16 cycles, keeping at most two
  assign scan_ticket = scan_timer_q == '1 && scan_tickets_q != 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_timer_q   <= '0;
      scan_tickets_q <= '0;
    end else if (init_q) begin
      scan_timer_q   <= scan_timer_q + 1'b1;
      scan_tickets_q <= scan_tickets_q + 2'(scan_ticket) - 2'(scan_advance);
    end
  end

  // Classify the record at the head of the input
  assign rec_killed  = rec.order.spec && ctl.slot_state[rec.order.slot] == SLOT_KILL;
  assign rec_bad_leg = rec.leg >= LEG_W'(LEGS_PER_SLICE);

  // Hold a record behind an older operation on its leg that it cannot follow
  function automatic logic blocks_record(
      input logic live, input leg_op_e op, input logic [LEG_W-1:0] leg, input logic spec,
      input logic [SLOT_W-1:0] slot, input logic [LEG_W-1:0] rec_leg, input logic rec_spec,
      input logic [SLOT_W-1:0] rec_slot);
    logic follows;
    follows = op == OP_RECORD && (!spec || (rec_spec && rec_slot == slot));
    return live && leg == rec_leg && !follows;
  endfunction

  assign s1_live = s1_valid_q && s1_touch_q;
  assign s2_live = s2_valid_q && s2_touch_q;
  assign res_conflict = (s1_live && s1_leg_q == resolve_leg) || (s2_live && s2_leg_q == resolve_leg);
  assign host_conflict = (s1_live && s1_leg_q == host_leg) || (s2_live && s2_leg_q == host_leg);
  assign scan_conflict = (s1_live && s1_leg_q == scan_leg) || (s2_live && s2_leg_q == scan_leg);

  assign spec_in_flight = 2'(s1_valid_q && s1_op_q == OP_RECORD && s1_order_q.spec) +
      2'(s2_valid_q && s2_op_q == OP_RECORD && s2_order_q.spec);
  assign s1_blocks = blocks_record(
      s1_live,
      s1_op_q,
      s1_leg_q,
      s1_order_q.spec,
      s1_order_q.slot,
      rec.leg,
      rec.order.spec,
      rec.order.slot
  );
  assign s2_blocks = blocks_record(
      s2_live,
      s2_op_q,
      s2_leg_q,
      s2_order_q.spec,
      s2_order_q.slot,
      rec.leg,
      rec.order.spec,
      rec.order.slot
  );
  assign rec_conflict = s1_blocks || s2_blocks;
  assign rec_blocked = issue_hit && !(rec.order.spec && issue_open && issue_slot == rec.order.slot);
  assign rec_full = rec.order.spec && (32'(entry_count) + 32'(spec_in_flight) >= SPEC_ENTRIES);
  assign credit_ok = 32'(walk_count) + 32'(s1_valid_q) + 32'(s2_valid_q) < WALK_DEPTH;

  // Classify the host command
  assign host_leg = host_req.addr[LEG_W-1:0];
  assign host_is_cfg = host_req.table_sel == TBL_LEG_CONFIG;
  assign host_is_state = host_req.table_sel == TBL_LEG_STATE;
  assign host_error       = !(host_is_cfg || host_is_state) ||
      !(host_req.op == HOST_READ || host_req.op == HOST_WRITE) ||
      host_req.addr >= HOST_ADDR_W'(LEGS_PER_SLICE);
  assign host_state_write = !host_error && host_is_state && host_req.op == HOST_WRITE;
  assign host_wait_conflict = host_state_write && host_conflict;
  assign read_bad_leg = scrub.req_leg >= LEG_W'(LEGS_PER_SLICE);

  // Candidates for the one issue slot of this cycle. A record of a killed slot changes nothing, so it
  // skips the stall checks and only waits for a slot to count its drop.
  assign cand_rec  = init_q && rec_in.valid && !rec_bad_leg && credit_ok &&
      (rec_killed || (!rec_conflict && !rec_blocked && !rec_full));
  assign cand_res = init_q && resolve_valid && credit_ok && !res_conflict;
  assign cand_host = init_q && host.req_valid && credit_ok && !host_wait_conflict;
  assign cand_read = init_q && scrub.req_valid && credit_ok;
  assign scan_skip = init_q && scan_tickets_q != '0 && scan_hit;
  assign cand_scan = init_q && scan_tickets_q != '0 && !scan_hit && credit_ok && !scan_conflict;

  // Grant in priority order, lifting a waiting requester after 15 cycles
  always_comb begin
    grant_rec  = 1'b0;
    grant_res  = 1'b0;
    grant_host = 1'b0;
    grant_read = 1'b0;
    grant_scan = 1'b0;
    if (cand_scan && scan_tickets_q == 2'd2) begin
      grant_scan = 1'b1;
    end else if (cand_host && host_wait_q == '1) begin
      grant_host = 1'b1;
    end else if (cand_read && read_wait_q == '1) begin
      grant_read = 1'b1;
    end else if (cand_res) begin
      grant_res = 1'b1;
    end else if (cand_rec) begin
      grant_rec = 1'b1;
    end else if (cand_host) begin
      grant_host = 1'b1;
    end else if (cand_read) begin
      grant_read = 1'b1;
    end else if (cand_scan) begin
      grant_scan = 1'b1;
    end
  end

  assign grant_any    = grant_rec || grant_res || grant_host || grant_read || grant_scan;
  assign scan_advance = grant_scan || scan_skip;
  assign buf_revisit_valid = scan_skip && sweep_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
      read_wait_q <= '0;
    end else begin
      if (grant_host || !host.req_valid) begin
        host_wait_q <= '0;
      end else if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
      if (grant_read || !scrub.req_valid) begin
        read_wait_q <= '0;
      end else if (read_wait_q != '1) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
    end
  end

  // Accept the input side
  assign rec_in.ready    = init_q && (grant_rec || (rec_in.valid && rec_bad_leg));
  assign host.req_ready  = grant_host;
  assign scrub.req_ready = grant_read;

  // Select the issued operation
  always_comb begin
    issue_op    = OP_SCAN;
    issue_leg   = scan_leg;
    issue_touch = 1'b1;
    if (grant_res) begin
      issue_op  = resolve_kill ? OP_UNDO : OP_COMMIT;
      issue_leg = resolve_leg;
    end else if (grant_rec) begin
      issue_op    = OP_RECORD;
      issue_leg   = rec.leg;
      issue_touch = !rec_killed;
    end else if (grant_host) begin
      issue_op    = OP_HOST;
      issue_leg   = host_leg;
      issue_touch = host_state_write;
    end else if (grant_read) begin
      issue_op    = OP_READ;
      issue_leg   = read_bad_leg ? '0 : scrub.req_leg;
      issue_touch = 1'b0;
    end
  end

  // Read both memories at issue, sweep them after reset
  always_comb begin
    state_rd_en   = grant_any;
    state_rd_addr = issue_leg;
    cfg_en        = grant_any;
    cfg_we        = grant_host && host_is_cfg && !host_error && host_req.op == HOST_WRITE;
    cfg_addr      = issue_leg;
    cfg_wr_data   = host_req.wdata[LEG_CFG_W-1:0];
    state_wr_en   = s2_valid_q && s2_mem_write_q;
    state_wr_addr = s2_leg_q;
    state_wr_data = s2_next_q;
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

  // Advance into the read stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      s1_op_q         <= issue_op;
      s1_leg_q        <= issue_leg;
      s1_touch_q      <= issue_touch;
      s1_killed_q     <= grant_rec && rec_killed;
      s1_body_q       <= rec.body;
      s1_venue_q      <= rec.venue_onehot;
      s1_stamp_q      <= rec.gap_epoch;
      s1_order_q      <= rec.order;
      s1_entry_q      <= resolve_index;
      s1_host_error_q <= host_error;
      s1_host_cfg_q   <= host_is_cfg;
      s1_host_write_q <= host_req.op == HOST_WRITE;
      s1_host_all_q   <= host_req.wdata[HOST_WRITE_ALL_BIT];
      s1_host_data_q  <= host_req.wdata[LEG_WORD_W-1:0];
      s1_read_bad_q   <= read_bad_leg;
    end
  end

  // Pick the newest copy of the leg. The memory returns old data for a read that meets a write, so an
  // operation that follows another on its leg takes the word from the write stage or the last write.
  assign ram_word      = state_rd_data;
  assign leg_cfg       = cfg_rd_data;
  assign forward_mem   = s2_valid_q && s2_mem_write_q && s2_leg_q == s1_leg_q;
  assign forward_entry = s2_valid_q && s2_entry_write_q && s2_leg_q == s1_leg_q;
  assign last_hit      = last_valid_q && last_leg_q == s1_leg_q;
  assign committed     = forward_mem ? s2_next_q : (last_hit ? last_word_q : ram_word);
  assign rec_hit       = forward_entry || stage_hit;
  assign rec_index     = forward_entry ? s2_entry_q : stage_index;
  assign read_index    = (s1_op_q == OP_COMMIT || s1_op_q == OP_UNDO) ? s1_entry_q : stage_index;

  assign host_given    = s1_host_data_q;

  always_comb begin
    host_word = committed;
    if (s1_host_all_q) begin
      host_word = s1_host_data_q;
    end else begin
      host_word.ref_price = host_given.ref_price;
      host_word.ref_valid = host_given.ref_valid;
    end
  end

  always_comb begin
    base  = committed;
    prior = committed;
    case (s1_op_q)
      OP_RECORD: begin
        if (forward_entry) begin
          base = s2_next_q;
        end else if (stage_hit) begin
          base = entry_word;
        end
        prior = base;
      end
      OP_COMMIT: begin
        base  = entry_word;
        prior = entry_word;
      end
      OP_UNDO: begin
        prior = entry_word;
      end
      default: begin
      end
    endcase
  end

  sng_leg_filter u_filter (
      .op           (s1_op_q),
      .killed       (s1_killed_q),
      .body         (s1_body_q),
      .venue_onehot (s1_venue_q),
      .stamp        (s1_stamp_q),
      .base         (base),
      .prior        (prior),
      .leg_cfg      (leg_cfg),
      .now          (now),
      .channel_epoch(channel_epoch),
      .verdict      (verdict),
      .drop         (drop),
      .next         (next),
      .change       (change),
      .d_bid        (d_bid),
      .d_ask        (d_ask),
      .went_stale   (went_stale)
  );

  // Find a free entry, leaving out one the write stage is taking
  always_comb begin
    taken = entry_valid;
    if (s2_valid_q && s2_alloc_q) begin
      taken[s2_entry_q] = 1'b1;
    end
    free_index = '0;
    for (int i = SPEC_ENTRIES - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        free_index = SPEC_W'(i);
      end
    end
  end

  // Decide what the operation writes and walks
  assign spec_effective = s1_order_q.spec && ctl.slot_state[s1_order_q.slot] != SLOT_COMMIT;

  always_comb begin
    s1_mem_write   = 1'b0;
    s1_entry_write = 1'b0;
    s1_walk        = change != FRESH_SAME;
    s1_kind        = WALK_STATUS;
    case (s1_op_q)
      OP_RECORD: begin
        s1_entry_write = !drop && (rec_hit || spec_effective);
        s1_mem_write   = !drop && !s1_entry_write;
        s1_walk        = !drop && (d_bid != '0 || d_ask != '0 || change != FRESH_SAME);
        s1_kind        = WALK_TICK;
      end
      OP_SCAN: begin
        s1_mem_write = next.stale != committed.stale ||
            next.counted_fresh != committed.counted_fresh;
      end
      OP_COMMIT: begin
        s1_mem_write = 1'b1;
      end
      OP_UNDO: begin
        s1_mem_write = 1'b1;
        s1_walk      = entry_walked || change != FRESH_SAME;
        s1_kind      = entry_walked ? WALK_UNDO : WALK_STATUS;
      end
      OP_HOST: begin
        s1_mem_write = !s1_host_error_q && !s1_host_cfg_q && s1_host_write_q && !stage_hit;
        s1_walk      = 1'b0;
      end
      default: begin
        s1_walk = 1'b0;
      end
    endcase
  end

  // Advance into the write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_op_q          <= s1_op_q;
      s2_leg_q         <= s1_leg_q;
      s2_touch_q       <= s1_touch_q;
      s2_next_q        <= (s1_op_q == OP_HOST) ? host_word : next;
      s2_mem_write_q   <= s1_mem_write;
      s2_entry_write_q <= s1_entry_write;
      s2_alloc_q       <= s1_entry_write && !rec_hit;
      s2_entry_q       <= (s1_op_q == OP_RECORD) ? (rec_hit ? rec_index : free_index) : s1_entry_q;
      s2_walk_q        <= s1_walk;
      s2_kind_q        <= s1_kind;
      s2_change_q      <= change;
      s2_d_bid_q       <= d_bid;
      s2_d_ask_q       <= d_ask;
      s2_list_q        <= leg_cfg.list;
      s2_order_q       <= s1_order_q;
      s2_entry_slot_q  <= entry_slot;
      s2_entry_tag_q   <= entry_tag;
      s2_verdict_q     <= verdict;
      s2_went_stale_q  <= went_stale;
      s2_error_q       <= s1_host_error_q || (!s1_host_cfg_q && s1_host_write_q && stage_hit);
      s2_rdata_q       <= '0;
      if (s1_host_write_q || s1_host_error_q) begin
        s2_rdata_q <= '0;
      end else if (s1_host_cfg_q) begin
        s2_rdata_q[LEG_CFG_W-1:0] <= leg_cfg;
      end else begin
        s2_rdata_q[LEG_WORD_W-1:0]     <= committed;
        s2_rdata_q[HOST_IN_BUFFER_BIT] <= stage_hit;
      end
      s2_view_q.bid           <= s1_read_bad_q ? '0 : committed.bid;
      s2_view_q.ask           <= s1_read_bad_q ? '0 : committed.ask;
      s2_view_q.counted_fresh <= !s1_read_bad_q && committed.counted_fresh;
      s2_view_q.speculative   <= !s1_read_bad_q && stage_hit;
      s2_view_q.slot          <= (!s1_read_bad_q && stage_hit) ? entry_slot : '0;
    end
  end

  // Remember the last memory write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= s2_valid_q && s2_mem_write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_mem_write_q) begin
      last_leg_q  <= s2_leg_q;
      last_word_q <= s2_next_q;
    end
  end

  // Leave the buffer or wait for the undo walk to be taken
  assign buf_pending_valid = s2_valid_q && s2_op_q == OP_UNDO && s2_walk_q && s2_kind_q == WALK_UNDO;
  assign buf_free_valid    = s2_valid_q && (s2_op_q == OP_COMMIT || s2_op_q == OP_UNDO) &&
      !buf_pending_valid;

  // Build the walk request
  assign push = s2_valid_q && s2_walk_q;

  always_comb begin
    push_epoch = (s2_kind_q == WALK_TICK) ? s2_order_q.epoch : ctl.epoch;
    push_slot = '0;
    push_slot.walk.kind = s2_kind_q;
    push_slot.walk.leg = s2_leg_q;
    push_slot.walk.list = s2_list_q;
    push_slot.walk.d_bid = s2_d_bid_q;
    push_slot.walk.d_ask = s2_d_ask_q;
    push_slot.walk.etf_bid = s2_next_q.bid;
    push_slot.walk.etf_ask = s2_next_q.ask;
    push_slot.walk.fresh = s2_change_q;
    // Count a leg once per slot in the banks: on its first walk under the entry, and on its undo
    push_slot.walk.slot_first  = (s2_kind_q == WALK_UNDO) ||
        (s2_kind_q == WALK_TICK && s2_entry_write_q && (s2_alloc_q || !stage_walked));
    push_slot.walk.order.epoch = push_epoch;
    push_slot.release_entry = s2_kind_q == WALK_UNDO;
    push_slot.entry = s2_entry_q;
    case (s2_kind_q)
      WALK_TICK: begin
        push_slot.walk.order = s2_order_q;
      end
      WALK_UNDO: begin
        push_slot.walk.order.spec = 1'b1;
        push_slot.walk.order.slot = s2_entry_slot_q;
        push_slot.walk.order.tag  = s2_entry_tag_q;
      end
      default: begin
      end
    endcase
  end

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
    if (s1_valid_q && s1_op_q == OP_RECORD) begin
      drain.busy[s1_order_q.epoch] = 1'b1;
    end
    if (s2_valid_q && s2_op_q == OP_RECORD) begin
      drain.busy[s2_order_q.epoch] = 1'b1;
    end
  end

  // Hold triggers while a loss of freshness travels
  assign drain.inhibit_valid = push && s2_change_q == FRESH_LOSS;
  assign drain.inhibit_epoch = push_epoch;

  // Finish a sweep once no scan, commit or undo is in flight and every skipped leg was revisited
  assign sweep_settled = !revisit_any &&
      !(s1_valid_q && (s1_op_q == OP_SCAN || s1_op_q == OP_COMMIT || s1_op_q == OP_UNDO)) &&
      !(s2_valid_q && (s2_op_q == OP_SCAN || s2_op_q == OP_COMMIT || s2_op_q == OP_UNDO));

  // Count events
  always_comb begin
    events_d = '0;
    if (init_q && rec_in.valid && rec_bad_leg) begin
      events_d[EV_SLICE_CHANNEL] = 1'b1;
    end
    if (s2_valid_q && s2_op_q == OP_RECORD) begin
      case (s2_verdict_q)
        FILTER_CHANNEL: events_d[EV_SLICE_CHANNEL] = 1'b1;
        FILTER_KILLED:  events_d[EV_SLICE_KILLED] = 1'b1;
        FILTER_SUSPECT: events_d[EV_SLICE_SUSPECT] = 1'b1;
        FILTER_NO_REF:  events_d[EV_SLICE_NO_REFERENCE] = 1'b1;
        FILTER_ZERO:    events_d[EV_SLICE_ZERO] = 1'b1;
        FILTER_CROSSED: events_d[EV_SLICE_CROSSED] = 1'b1;
        FILTER_BAND:    events_d[EV_SLICE_BAND] = 1'b1;
        default: begin
        end
      endcase
    end
    if (s2_valid_q && s2_went_stale_q && s2_mem_write_q) begin
      events_d[EV_SLICE_STALE] = 1'b1;
    end
    if (push && s2_kind_q == WALK_UNDO) begin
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
      host.rsp_valid  <= s2_valid_q && s2_op_q == OP_HOST;
      scrub.rsp_valid <= s2_valid_q && s2_op_q == OP_READ;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_op_q == OP_HOST) begin
      host.rsp.error <= s2_error_q;
      host.rsp.rdata <= s2_rdata_q;
    end
    if (s2_valid_q && s2_op_q == OP_READ) begin
      scrub.rsp <= s2_view_q;
    end
  end

endmodule
