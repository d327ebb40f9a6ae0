// Leg state checks

module sng_leg_state_chk
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init_done,
    input logic                                       rec_valid,
    input logic                                       rec_ready,
    input logic                                       walk_valid,
    input logic                                       walk_ready,
    input walk_t                                      walk,
    input logic                                       host_req_valid,
    input logic                                       host_req_ready,
    input logic                                       host_rsp_valid,
    input logic                                       scrub_req_valid,
    input logic                                       scrub_req_ready,
    input logic                                       scrub_rsp_valid,
    input logic                                       scrub_pass_open,
    input logic        [      PASS_W-1:0]             scrub_pass,
    input logic        [       LEG_W-1:0]             scrub_req_leg,
    input slot_state_e [       SLOTS-1:0]             slot_state,
    input logic        [       SLOTS-1:0]             slot_release,
    input logic                                       stage_record,
    input logic        [      SLOT_W-1:0]             stage_slot,
    input logic                                       write_valid,
    input logic        [      SLOT_W-1:0]             write_slot,
    input logic        [SPEC_ENTRIES-1:0]             entry_valid,
    input logic        [SPEC_ENTRIES-1:0]             entry_pending,
    input logic        [SPEC_ENTRIES-1:0]             entry_resolving,
    input logic        [SPEC_ENTRIES-1:0]             entry_walked,
    input logic        [SPEC_ENTRIES-1:0][ LEG_W-1:0] entry_leg,
    input logic        [SPEC_ENTRIES-1:0][SLOT_W-1:0] entry_slot,
    input logic                                       alloc_valid,
    input logic        [      SPEC_W-1:0]             alloc_index,
    input logic        [       LEG_W-1:0]             alloc_leg,
    input logic        [      SLOT_W-1:0]             alloc_slot,
    input logic                                       free_valid,
    input logic        [      SPEC_W-1:0]             free_index,
    input logic                                       pending_valid,
    input logic        [      SPEC_W-1:0]             pending_index,
    input logic                                       release_valid,
    input logic        [      SPEC_W-1:0]             release_index,
    input logic                                       push,
    input walk_kind_e                                 push_kind,
    input logic        [       LEG_W-1:0]             push_leg,
    input mark_t                                      push_mark,
    input logic                                       grant_rec,
    input logic                                       rec_killed,
    input logic        [       LEG_W-1:0]             rec_leg,
    input logic                                       rec_spec,
    input logic        [      SLOT_W-1:0]             rec_slot,
    input logic                                       issue_hit,
    input logic                                       issue_open,
    input logic                                       stall,
    input logic                                       issue_valid,
    input logic                                       hold,
    input logic                                       held_record,
    input logic                                       held_bad,
    input logic                                       held_write,
    input logic                                       report_bad,
    input logic                                       inhibit_valid,
    input logic        [      EPOCH_W-1:0]             inhibit_epoch,
    input logic        [      EPOCH_W-1:0]             epoch,
    input logic                                       gap_push,
    input logic                                       gap_pending,
    input logic                                       gap_full,
    input logic                                       gap_valid,
    input logic                                       gap_ready,
    input logic                                       cfg_fix_write,
    input logic                                       write_bad,
    input logic                                       basis_latch,
    input logic                                       basis_pending,
    input logic                                       basis_answer_wait,
    input logic                                       basis_issue,
    input logic        [       LEG_W-1:0]             issue_leg,
    input logic                                       read_record,
    input logic        [       LEG_W-1:0]             read_leg_stage,
    input logic                                       push_spec,
    input logic        [       TAG_W-1:0]             push_tag,
    input logic                                       push_first,
    input fresh_change_e                              push_fresh,
    input logic signed [     DELTA_W-1:0]             push_d_bid,
    input logic signed [     DELTA_W-1:0]             push_d_ask,
    input logic                                       read_valid,
    input logic                                       stage_hit,
    input logic                                       stage_pending,
    input logic        [      SPEC_W-1:0]             stage_index,
    input logic                                       write_stage_valid,
    input logic        [       LEG_W-1:0]             write_leg,
    input logic                                       same_leg,
    input logic                                       last_valid,
    input logic        [       LEG_W-1:0]             last_leg,
    input logic                                       last_hit,
    input logic                                       stale_event,
    input logic                                       write_mem,
    input leg_op_e                                    write_op,
    input logic                                       write_stale,
    input logic                                       write_went_stale,
    input logic        [      SPEC_W-1:0]             write_entry,
    input logic        [SPEC_ENTRIES-1:0]             entry_went_stale
);

  localparam int unsigned READ_LATENCY_MAX = 5;
  localparam int unsigned READ_WAIT_MAX = 17;
  localparam int unsigned READ_WAIT_W = 5;
  localparam int unsigned READ_CNT_W = 3;
  localparam int unsigned GAP_TAIL = 4;

  logic                                 duplicate_leg;
  logic                                 pending_tick;
  logic                                 read_fire;
  logic [READ_LATENCY_MAX-1:0]            read_fire_q;
  logic [READ_LATENCY_MAX-1:0][LEG_W-1:0] read_leg_q;
  logic [READ_CNT_W-1:0]                read_open_q;
  logic [READ_CNT_W-1:0]                read_recent;
  logic [          2:0]                 gap_after_q;
  logic                                 gap_held;
  logic                                 hold_q;
  logic                                 gap_inhibit;
  logic                                 gap_queue_room;
  logic                                 bad_unused;
  logic                                 hold_once;
  logic                                 stall_no_issue;
  logic [   READ_WAIT_W-1:0]            read_waited_q;
  logic                                 pass_open_q;
  logic [        PASS_W-1:0]            pass_q;
  logic                                 pass_live;
  logic                                 pass_live_q;
  logic                                 read_counts;
  logic [         LEG_W-1:0]            read_leg;
  logic [LEGS_PER_SLICE-1:0]            seen_q;
  logic                                 seen_any_q;
  logic [         LEG_W-1:0]            seen_max_q;
  logic                                 push_seen;
  logic                                 push_covered;
  logic                                 other_slot_entry;
  logic                                 read_answered;
  logic                                 read_in_time;
  logic                                 mark_after_read;
  logic                                 mark_in_pass;
  logic                                 mark_covered;
  logic                                 undo_at_pending;
  logic                                 undo_at_release;
  logic                                 undo_not_freed;
  logic                                 tick_waits;
  logic [         SLOTS-1:0]            released_q;
  logic [         SLOTS-1:0]            slot_held;
  logic                                 release_clear;
  logic                                 record_after_take;
  logic                                 basis_leg_buffered;
  logic                                 basis_leg_free;
  logic                                 basis_holds_records;
  logic                                 basis_port_closed;
  logic                                 basis_walk_plain;
  logic                                 entry_slot_live;
  logic                                 lookup_hit;
  logic                                 lookup_pending;
  logic [        SPEC_W-1:0]            lookup_index;
  logic                                 stage_lookup;
  logic                                 stage_compares;
  logic                                 stale_store;
  logic                                 stale_store_q;
  logic                                 stale_counted;
  logic                                 was_up_q;

  // Follow the read handshake to the answer. An answer comes three cycles after the read is taken, and
  // one more for each time the read or the operation ahead of it waits for corrected words.
  assign read_fire = scrub_req_valid && scrub_req_ready;

  always_comb begin
    read_recent = '0;
    for (int unsigned i = 0; i < READ_LATENCY_MAX; i++) begin
      read_recent = read_recent + READ_CNT_W'(read_fire_q[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_fire_q   <= '0;
      read_leg_q    <= '0;
      read_open_q   <= '0;
      read_waited_q <= '0;
    end else begin
      read_fire_q <= {read_fire_q[READ_LATENCY_MAX-2:0], read_fire};
      read_leg_q  <= {read_leg_q[READ_LATENCY_MAX-2:0], scrub_req_leg};
      read_open_q <= read_open_q + READ_CNT_W'(read_fire) - READ_CNT_W'(scrub_rsp_valid);
      if (!scrub_req_valid || scrub_req_ready) begin
        read_waited_q <= '0;
      end else if (read_waited_q != '1 && !stall) begin
        read_waited_q <= read_waited_q + 1'b1;
      end
    end
  end

  // Find the leg of the oldest open read
  always_comb begin
    logic [READ_CNT_W-1:0] newer;
    newer    = '0;
    read_leg = '0;
    for (int unsigned i = 0; i < READ_LATENCY_MAX; i++) begin
      if (read_fire_q[i]) begin
        newer = newer + 1'b1;
        if (newer == read_open_q) begin
          read_leg = read_leg_q[i];
        end
      end
    end
  end

  // Record the legs answered in the live pass. A pass is live from the cycle after it opens until it
  // closes or its number changes, and a read counts when its answer arrives with the pass live.
  assign pass_live = scrub_pass_open && pass_open_q && scrub_pass == pass_q;
  assign read_counts = scrub_rsp_valid && pass_live_q && pass_live &&
      read_leg < LEG_W'(LEGS_PER_SLICE);
  assign push_seen = seen_q[push_leg] || (read_counts && read_leg == push_leg);
  assign push_covered = (seen_any_q && push_leg <= seen_max_q) ||
      (read_counts && push_leg <= read_leg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open_q <= 1'b0;
      pass_q      <= '0;
      pass_live_q <= 1'b0;
      seen_q      <= '0;
      seen_any_q  <= 1'b0;
      seen_max_q  <= '0;
    end else begin
      pass_open_q <= scrub_pass_open;
      pass_q      <= scrub_pass;
      pass_live_q <= pass_live;
      if (!pass_live) begin
        seen_q     <= '0;
        seen_any_q <= 1'b0;
        seen_max_q <= '0;
      end else if (read_counts) begin
        seen_q[read_leg] <= 1'b1;
        seen_any_q       <= 1'b1;
        if (!seen_any_q || read_leg > seen_max_q) begin
          seen_max_q <= read_leg;
        end
      end
    end
  end

  // Find two entries of one leg, or a tick pushed while its leg waits for its undo to be taken
  always_comb begin
    duplicate_leg    = 1'b0;
    pending_tick     = 1'b0;
    other_slot_entry = 1'b0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < SPEC_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_leg[i] == entry_leg[j]) begin
          duplicate_leg = 1'b1;
        end
      end
      if (entry_valid[i] && entry_leg[i] == rec_leg && !(rec_spec && rec_slot == entry_slot[i] &&
          !entry_pending[i] && !entry_resolving[i])) begin
        other_slot_entry = 1'b1;
      end
      if (push && push_kind == WALK_TICK && entry_valid[i] && entry_pending[i] &&
          entry_leg[i] == push_leg) begin
        pending_tick = 1'b1;
      end
    end
  end

  // Find an entry whose slot has been freed, which no verdict can resolve any more
  always_comb begin
    entry_slot_live = 1'b1;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (entry_valid[i] && slot_state[entry_slot[i]] == SLOT_FREE) begin
        entry_slot_live = 1'b0;
      end
    end
  end

  // Look the read stage's leg up in the entries as they stand
  always_comb begin
    lookup_hit     = 1'b0;
    lookup_pending = 1'b0;
    lookup_index   = '0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (entry_valid[i] && entry_leg[i] == read_leg_stage) begin
        lookup_hit     = 1'b1;
        lookup_pending = entry_pending[i];
        lookup_index   = SPEC_W'(i);
      end
    end
  end

  // The leg matches that were formed a cycle ahead agree with the stages they describe
  assign stage_lookup = !read_valid || (stage_hit == lookup_hit &&
      (!lookup_hit || (stage_index == lookup_index && stage_pending == lookup_pending)));
  assign stage_compares = !read_valid ||
      ((!write_stage_valid || same_leg == (write_leg == read_leg_stage)) &&
       (!last_valid || last_hit == (last_leg == read_leg_stage)));

  // Find an entry, or a record about to take one, of the leg of an issued basis write
  always_comb begin
    basis_leg_buffered = 1'b0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (entry_valid[i] && !entry_pending[i] && entry_leg[i] == issue_leg) begin
        basis_leg_buffered = 1'b1;
      end
    end
    if (read_record && read_leg_stage == issue_leg) begin
      basis_leg_buffered = 1'b1;
    end
    if (alloc_valid && alloc_leg == issue_leg) begin
      basis_leg_buffered = 1'b1;
    end
  end

  // A basis write issues only once its leg has left the buffer, holds the records behind it while it waits,
  // and keeps the port closed until it is answered. Its walk is committed and moves both sides alike.
  assign basis_leg_free      = !basis_issue || !basis_leg_buffered;
  assign basis_holds_records = !(grant_rec && !rec_killed && basis_pending);
  assign basis_port_closed   = !(host_req_ready && (basis_pending || basis_answer_wait));
  assign basis_walk_plain    = !(push && push_kind == WALK_BASIS) ||
      (!push_spec && push_tag == '0 && !push_first && push_fresh == FRESH_SAME && push_d_bid == push_d_ask);

  // Invariants as single expressions, so that a proof can assert them as they are.
  // Every answer belongs to an open read, no read stays open past the longest latency, and a waiting
  // read is forced in time once the cycles without an issue slot are left out.
  assign read_answered = (!scrub_rsp_valid || read_open_q != '0) && read_open_q <= read_recent &&
      !(scrub_rsp_valid && read_open_q == READ_CNT_W'(1) && (read_fire_q[0] || read_fire_q[1]));
  assign read_in_time = !scrub_req_valid || read_waited_q <= READ_WAIT_W'(READ_WAIT_MAX);

  // A walk formed after the read of its leg is marked with the pass, and a mark needs a read at or above
  assign mark_after_read = !(push && pass_live && push_seen) ||
      (push_mark.valid && push_mark.pass == scrub_pass);
  assign mark_in_pass = !(push && push_mark.valid) ||
      (pass_live && push_covered && push_mark.pass == scrub_pass);
  assign mark_covered = !(push && pass_live && push_covered) || push_mark.valid;

  // An entry waits only once its undo is queued, leaves only as that undo is taken, and a walked
  // entry of a killed slot never leaves without one unless its leg holds an uncorrectable word
  assign undo_at_pending = !pending_valid ||
      (push && push_kind == WALK_UNDO && push_leg == entry_leg[pending_index]);
  assign undo_at_release = !release_valid ||
      (walk_valid && walk_ready && walk.kind == WALK_UNDO && walk.leg == entry_leg[release_index]);
  assign undo_not_freed = !free_valid || write_bad ||
      !(entry_walked[free_index] && slot_state[entry_slot[free_index]] == SLOT_KILL);

  // No tick of a leg issues while an entry of the leg, or one being taken, belongs to another slot
  assign tick_waits = !(grant_rec && !rec_killed) || (!other_slot_entry &&
      !(alloc_valid && alloc_leg == rec_leg && !(rec_spec && rec_slot == alloc_slot)));

  // Find the slots that the slice still holds
  always_comb begin
    slot_held = '0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (entry_valid[i]) begin
        slot_held[entry_slot[i]] = 1'b1;
      end
    end
    if (stage_record) begin
      slot_held[stage_slot] = 1'b1;
    end
    if (write_valid) begin
      slot_held[write_slot] = 1'b1;
    end
    if (rec_valid && rec_ready && rec_spec) begin
      slot_held[rec_slot] = 1'b1;
    end
  end

  // Remember released slots until they are taken again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slot_release[slot]) begin
          released_q[slot] <= 1'b1;
        end else if (slot_state[slot] != SLOT_FREE) begin
          released_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Scrub passes restart a released slot by timing alone. The slot's earlier use must therefore have left
  // the slice by the release, and no record of it may arrive later.
  assign release_clear = (slot_release & slot_held) == '0;
  assign record_after_take = !(rec_valid && rec_ready && rec_spec && released_q[rec_slot] &&
      slot_state[rec_slot] == SLOT_FREE);

  // Hold the trigger inhibit from a lost record until its gap request has been taken and four cycles
  // more, and wherever a word is uncorrectable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_after_q <= '0;
    end else if (gap_valid && gap_ready) begin
      gap_after_q <= 3'(GAP_TAIL);
    end else if (gap_after_q != '0) begin
      gap_after_q <= gap_after_q - 1'b1;
    end
  end

  assign gap_held = gap_push || gap_pending || gap_after_q != '0 || report_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold;
    end
  end

  assign gap_inhibit     = !gap_held || (inhibit_valid && inhibit_epoch == epoch);
  assign gap_queue_room  = !(gap_push && gap_full);
  assign bad_unused      = !(hold && held_record && held_bad && held_write);
  assign hold_once       = !(hold && hold_q);
  assign stall_no_issue  = !(cfg_fix_write && issue_valid);

  a_gap_inhibit :
  assert property (@(posedge clk) disable iff (!rst_n) gap_inhibit);

  a_gap_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) gap_queue_room);

  // An uncorrectable word changes nothing, a held operation waits one cycle only, and a configuration
  // write-back takes a cycle without an issue
  a_bad_unused :
  assert property (@(posedge clk) disable iff (!rst_n) bad_unused);

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold_once);

  a_stall_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n) stall_no_issue);

  // Handshakes
`ifndef FORMAL
  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_ready |=> walk_valid && $stable(
      walk
  ));

  a_no_record_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |-> init_done);

  a_no_host_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_ready |-> init_done && host_req_valid);

  a_host_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_valid && host_req_ready && !basis_latch |-> ##[3:5] host_rsp_valid);

  // A basis write taken to wait is answered once it has left the wait
  a_basis_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    basis_pending && basis_issue |-> ##[3:5] host_rsp_valid);
`endif

  // Basis writes
  a_basis_leg_free :
  assert property (@(posedge clk) disable iff (!rst_n) basis_leg_free);

  a_basis_holds_records :
  assert property (@(posedge clk) disable iff (!rst_n) basis_holds_records);

  a_basis_port_closed :
  assert property (@(posedge clk) disable iff (!rst_n) basis_port_closed);

  a_basis_walk_plain :
  assert property (@(posedge clk) disable iff (!rst_n) basis_walk_plain);

  // Scrub reads
`ifndef FORMAL
  a_scrub_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_req_valid && scrub_req_ready |-> ##[3:5] scrub_rsp_valid);
`endif

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read_answered);

`ifndef FORMAL
  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_req_ready |-> init_done && scrub_req_valid);
`endif

  a_read_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) read_in_time);

  // Capture marks of the scrub pass
  a_mark_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) mark_after_read);

  a_mark_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mark_in_pass);

  a_mark_covered :
  assert property (@(posedge clk) disable iff (!rst_n) mark_covered);

  // Speculation buffer
  a_one_entry_per_leg :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_leg);

  // An entry leaves only at its slot's verdict, and the records and any basis write of its leg wait for it, so its
  // slot is never freed while it is held
  a_entry_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n) entry_slot_live);

`ifndef FORMAL
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !entry_valid[alloc_index]);

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> entry_valid[release_index] && entry_pending[release_index]);
`endif

  a_undo_at_pending :
  assert property (@(posedge clk) disable iff (!rst_n) undo_at_pending);

  a_undo_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) undo_at_release);

  a_undo_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n) undo_not_freed);

  a_tick_waits :
  assert property (@(posedge clk) disable iff (!rst_n) tick_waits);

`ifndef FORMAL
  for (genvar i = 0; i < SPEC_ENTRIES; i++) begin : g_entry
    a_leave_after_undo :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[i] && entry_walked[i] && slot_state[entry_slot[i]] == SLOT_KILL ##1 !entry_valid[i]
        |-> $past(
        release_valid && release_index == SPEC_W'(i)
    ));
  end
`endif

  a_stage_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) stage_lookup);

  a_stage_compares :
  assert property (@(posedge clk) disable iff (!rst_n) stage_compares);

  // Slot release
  a_release_clear :
  assert property (@(posedge clk) disable iff (!rst_n) release_clear);

  a_record_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) record_after_take);

  // Walk order of one leg
  a_no_tick_before_undo :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_tick);

`ifndef FORMAL
  a_record_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_rec && !rec_killed |-> !(issue_hit && !issue_open));
`endif

  // Hold off the checks that look back for the first cycle after reset, whose past values can predate a reset of
  // one edge. The flop gates them, because disable iff reads its current value, already set then.
  always_ff @(posedge clk) was_up_q <= rst_n;

  // STALE counts a write-stage store of a word whose stale flag is new, set by the filter or carried by the
  // committed entry, one cycle later. Host writes count none.
  assign stale_store = write_stage_valid && write_mem && write_op != OP_HOST && write_stale &&
      (write_went_stale || (write_op == OP_COMMIT && entry_went_stale[write_entry]));

  always_ff @(posedge clk) stale_store_q <= stale_store;

  assign stale_counted = !was_up_q || stale_event == stale_store_q;

  a_stale_counted :
  assert property (@(posedge clk) disable iff (!rst_n) stale_counted);

  c_undo_taken :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid);

  c_chain :
  cover property (@(posedge clk) disable iff (!rst_n) grant_rec && issue_hit && issue_open);

  c_marked_walk :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_mark.valid);

  c_marked_undo :
  cover property (@(posedge clk) disable iff (!rst_n)
    push && push_kind == WALK_UNDO && push_mark.valid);

endmodule

bind sng_leg_state sng_leg_state_chk u_sng_leg_state_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .rec_valid      (rec_in.valid),
    .rec_ready      (rec_in.ready),
    .walk_valid     (walk_out.valid),
    .walk_ready     (walk_out.ready),
    .walk           (walk_out.data),
    .host_req_valid (host.req_valid),
    .host_req_ready (host.req_ready),
    .host_rsp_valid (host.rsp_valid),
    .scrub_req_valid(scrub.req_valid),
    .scrub_req_ready(scrub.req_ready),
    .scrub_rsp_valid(scrub.rsp_valid),
    .scrub_pass_open(scrub.pass_open),
    .scrub_pass     (scrub.pass),
    .scrub_req_leg  (scrub.req_leg),
    .slot_state     (ctl.slot_state),
    .slot_release   (ctl.slot_release),
    .stage_record   (s1_valid && s1.op == OP_RECORD && s1.order.spec),
    .stage_slot     (s1.order.slot),
    .write_valid    (s2_valid && s2.entry_write),
    .write_slot     (s2.order.slot),
    .entry_valid    (u_buffer.valid_q),
    .entry_pending  (u_buffer.pending_q),
    .entry_resolving(u_buffer.resolving_q),
    .entry_walked   (u_buffer.walked_q),
    .entry_leg      (u_buffer.leg_q),
    .entry_slot     (u_buffer.slot_q),
    .alloc_valid    (s2_valid && s2.entry_write && s2.alloc),
    .alloc_index    (s2.entry),
    .alloc_leg      (s2.leg),
    .alloc_slot     (s2.order.slot),
    .free_valid     (buf_free_valid),
    .free_index     (s2.entry),
    .pending_valid  (buf_pending_valid),
    .pending_index  (s2.entry),
    .release_valid  (buf_release_valid),
    .release_index  (buf_release_index),
    .push           (push),
    .push_kind      (push_slot.walk.kind),
    .push_leg       (push_slot.walk.leg),
    .push_mark      (push_slot.walk.mark),
    .grant_rec      (u_issue.grant_rec),
    .rec_killed     (u_issue.rec_killed),
    .rec_leg        (rec.leg),
    .rec_spec       (rec.order.spec),
    .rec_slot       (rec.order.slot),
    .issue_hit      (issue_hit),
    .issue_open     (issue_open),
    .stall          (hold || row_write),
    .issue_valid    (issue_valid),
    .hold           (hold),
    .held_record    (s1_valid && s1.op == OP_RECORD),
    .held_bad       (state_bad || cfg_bad || basis_bad),
    .held_write     (u_pipe.s1_mem_write || u_pipe.s1_entry_write || u_pipe.s1_walk),
    .report_bad     (state_bad || cfg_bad || (basis_bad && !basis_quiet)),
    .inhibit_valid  (drain.inhibit_valid),
    .inhibit_epoch  (drain.inhibit_epoch),
    .epoch          (ctl.epoch),
    .gap_push       (gap_push),
    .gap_pending    (ecc_gap.valid),
    .gap_full       (gap_count_q == GAP_CNT_W'(GAP_DEPTH) && !gap_pop),
    .gap_valid      (ecc_gap.valid),
    .gap_ready      (ecc_gap.ready),
    .cfg_fix_write  (row_write),
    .write_bad      (s2_valid && s2.ecc_error),
    .basis_latch    (u_issue.basis_latch),
    .basis_pending  (u_issue.pending_q),
    .basis_answer_wait(u_issue.answer_wait_q),
    .basis_issue    (issue_valid && issue.op == OP_HOST && issue.host_basis && issue.host_write &&
                     !issue.host_error),
    .issue_leg      (issue.leg),
    .read_record    (s1_valid && s1.op == OP_RECORD && !s1.killed),
    .read_leg_stage (s1.leg),
    .push_spec      (push_slot.walk.order.spec),
    .push_tag       (push_slot.walk.order.tag),
    .push_first     (push_slot.walk.slot_first),
    .push_fresh     (push_slot.walk.fresh),
    .push_d_bid     (push_slot.walk.d_bid),
    .push_d_ask     (push_slot.walk.d_ask),
    .read_valid     (s1_valid),
    .stage_hit      (stage_hit),
    .stage_pending  (stage_pending),
    .stage_index    (stage_index),
    .write_stage_valid(s2_valid),
    .write_leg      (s2.leg),
    .same_leg       (u_pipe.same_leg),
    .last_valid     (u_pipe.u_forward.last_valid_q),
    .last_leg       (u_pipe.u_forward.last_leg_q),
    .last_hit       (u_pipe.last_hit),
    .stale_event    (events[EV_SLICE_STALE]),
    .write_mem      (s2.mem_write),
    .write_op       (s2.op),
    .write_stale    (s2.next.stale),
    .write_went_stale(s2.went_stale),
    .write_entry    (s2.entry),
    .entry_went_stale(u_buffer.went_stale_q)
);
