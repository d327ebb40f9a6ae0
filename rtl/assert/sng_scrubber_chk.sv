// Scrubber checks

module sng_scrubber_chk
  import sng_pkg::*;
  import sng_scrub_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input logic                                host_req_valid,
    input logic                                host_req_ready,
    input logic                                host_rsp_valid,
    input logic                                fix_valid,
    input logic                                fix_taken,
    input fix_t                                fix,
    input logic      [        BANK_W-1:0]      bank_sel,
    input logic      [         BANKS-1:0]      fix_done_valid,
    input fix_done_t [         BANKS-1:0]      fix_done,
    input logic                                pass_open,
    input logic      [        PASS_W-1:0]      pass,
    input logic      [       BASKETS-1:0]      set_sel,
    input logic      [      BASKET_W-1:0]      basket,
    input logic                                basket_sel,
    input logic                                swap_active,
    input logic                                barrier_clear,
    input logic      [EV_SCRUB_COUNT-1:0]      events,
    input logic      [        SLICES-1:0]      leg_req_valid,
    input logic      [        SLICES-1:0]      leg_req_ready,
    input logic      [         LEG_W-1:0]      leg_req_leg,
    input logic      [        SLICES-1:0]      leg_rsp_valid,
    input logic      [        SLICES-1:0][3:0] leg_held,
    input logic      [        SLICES-1:0][3:0] leg_answered,
    input logic      [   SCRUB_LEN_W-1:0]      summed,
    input logic      [   SCRUB_LEN_W-1:0]      total,
    input logic                                dot_start,
    input logic                                fetch_take,
    input logic                                fetch_arrive,
    input logic      [               3:0]      fetch_count,
    input logic      [               3:0]      fetch_inflight,
    input logic                                window,
    input logic                                note_valid,
    input logic                                note_busy,
    input logic                                note_spoils_new,
    input logic                                note_spoils_held,
    input logic                                note_hold,
    input host_req_t                           note_cmd,
    input host_req_t                           held_cmd,
    input logic                                word_bad,
    input logic                                patrol_write,
    input logic                                patrol_dirty,
    input logic                                host_list_write,
    input logic      [SCRUB_ENTRY_CODE_W-1:0]  host_list_code,
    input logic                                host_basket_write,
    input logic      [SCRUB_BASKET_CODE_W-1:0] host_basket_code,
    input logic                                host_flip
);

  localparam int unsigned ROB_DEPTH = 8;
  localparam int unsigned FETCH_DEPTH = 8;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold off the checks that look back for the first cycle after reset, whose past values can predate a reset of
  // one edge. The flop gates their antecedents, because disable iff reads its current value, already set then.
  logic was_up_q;

  always_ff @(posedge clk) was_up_q <= rst_n;

  // Host port
  a_host_after_init :
  assert property (host_req_ready |-> init_done);
  a_host_answer :
  assert property (host_req_valid && host_req_ready |-> ##LIST_LATENCY host_rsp_valid);
  a_host_no_extra :
  assert property (!(host_req_valid && host_req_ready) |-> ##LIST_LATENCY !host_rsp_valid);

  // List fetch: each granted read lands once, a fixed time later, in a queue with room for it
  a_fetch_arrive :
  assert property (fetch_take |-> ##LIST_LATENCY fetch_arrive);
  a_fetch_no_extra :
  assert property (!fetch_take |-> ##LIST_LATENCY !fetch_arrive);
  a_fetch_room :
  assert property (32'(fetch_count) + 32'(fetch_inflight) <= FETCH_DEPTH);
  a_fetch_empty_at_start :
  assert property (dot_start |-> fetch_inflight == '0);

  // Pass commands, one at a time, each answered once by its own bank
  logic fix_waiting_q;
  logic fix_answer;

  assign fix_answer = fix_done_valid[bank_sel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_waiting_q <= 1'b0;
    end else if (fix_taken) begin
      fix_waiting_q <= 1'b1;
    end else if (fix_answer) begin
      fix_waiting_q <= 1'b0;
    end
  end

  a_fix_hold :
  assert property (fix_valid && !fix_taken |=> fix_valid && $stable(fix) && $stable(bank_sel));
  a_fix_own_bank :
  assert property (fix_valid |-> basket_bank(fix.basket) == bank_sel);
  a_fix_single :
  assert property (fix_valid |-> !fix_waiting_q);
  a_fix_stable_waiting :
  assert property (was_up_q && fix_waiting_q |-> $stable(fix) && $stable(bank_sel));
  a_fix_done_expected :
  assert property (fix_answer |-> fix_waiting_q && !fix_taken);
  a_fix_done_op :
  assert property (fix_answer |-> fix_done[bank_sel].op == fix.op);
  a_fix_done_own_bank :
  assert property ((fix_done_valid & ~(BANKS'(1) << bank_sel)) == '0);
  a_fix_swap_only_in_swap :
  assert property (fix_valid && fix.swap |-> swap_active);
  a_fix_pass_number :
  assert property (fix_valid |-> fix.pass == pass);
  a_check_after_barrier :
  assert property (was_up_q && $rose(fix_valid) && (fix.op == FIX_CHECK) |-> $past(barrier_clear));

  // Spoiling commands: before the check is sent they abort the pass, after it they are held until it is answered
  // The hold is registered, so it follows the command and the answer by one cycle.
  logic check_out;
  logic spoils_now;
  logic hold_due;
  logic window_q;
  logic spoiled_q;

  assign check_out  = (fix.op == FIX_CHECK) && (fix_valid || fix_waiting_q);
  assign spoils_now = note_spoils_new || (note_spoils_held && !note_valid);
  assign hold_due   = check_out && !fix_answer && spoils_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q  <= 1'b0;
      spoiled_q <= 1'b0;
    end else begin
      window_q  <= window;
      spoiled_q <= (spoiled_q && !(window && !window_q)) || (window && note_spoils_new);
    end
  end

  a_no_check_after_spoil :
  assert property (was_up_q && $rose(fix_valid) && (fix.op == FIX_CHECK) |-> !spoiled_q);
  a_spoil_held_in_check :
  assert property (hold_due |=> note_hold);
  a_hold_only_in_check :
  assert property (was_up_q && note_hold |-> $past(hold_due));
  a_hold_until_answer :
  assert property (note_hold && note_busy && !note_valid && !fix_answer |=> note_hold);
  a_hold_ends_after_answer :
  assert property (check_out && fix_answer |=> !note_hold);

  // Reads of any table and basis writes spoil no pass and are never held
  a_read_spoils_nothing :
  assert property (note_valid && (note_cmd.op == HOST_READ) |-> !note_spoils_new);
  a_basis_spoils_nothing :
  assert property (note_valid && (note_cmd.table_sel == TBL_LEG_BASIS) |-> !note_spoils_new);
  a_read_or_basis_not_held :
  assert property (note_hold |-> (held_cmd.op != HOST_READ) && (held_cmd.table_sel != TBL_LEG_BASIS));

  // The slices see the pass open from the open's answer to the close's answer
  a_open_after_answer :
  assert property (was_up_q && $rose(pass_open) |-> $past(fix_answer && (fix.op == FIX_OPEN)));
  a_close_after_answer :
  assert property (was_up_q && $fell(pass_open) |-> $past(fix_answer && (fix.op != FIX_OPEN)));
  a_open_before_close :
  assert property (fix_valid && (fix.op != FIX_OPEN) |-> pass_open);
  a_closed_before_open :
  assert property (fix_valid && (fix.op == FIX_OPEN) |-> !pass_open);
  a_pass_stable :
  assert property (was_up_q && pass_open |-> $stable(pass));

  // Weight sets move only when a swap pass has opened
  a_set_moves_on_open :
  assert property (was_up_q && !$stable(set_sel) |-> $past(fix_answer && (fix.op == FIX_OPEN) && fix.swap));
  a_basket_sel :
  assert property (basket_sel == set_sel[basket]);
  a_set_one_basket :
  assert property (was_up_q && !$stable(set_sel) |-> $onehot(set_sel ^ $past(set_sel)));
  if (!SHADOW_EN) begin : g_no_shadow
    a_no_shadow :
    assert property ((set_sel == '0) && !swap_active && !(fix_valid && fix.swap));
  end

  // One outcome per pass
  a_swap_event_at_end :
  assert property (was_up_q && events[EV_SCRUB_SWAP] |-> !swap_active && $past(swap_active));
  a_outcome_exclusive :
  assert property ($onehot0(
      {
        events[EV_SCRUB_PASS],
        events[EV_SCRUB_CORRECT],
        events[EV_SCRUB_RETRY],
        events[EV_SCRUB_ORDER],
        events[EV_SCRUB_FX_LIST]
      }
  ));
  a_outcome_on_close :
  assert property (was_up_q && (|{events[EV_SCRUB_PASS], events[EV_SCRUB_CORRECT], events[EV_SCRUB_RETRY],
                                 events[EV_SCRUB_ORDER], events[EV_SCRUB_FX_LIST]}) |-> $fell(
      pass_open
  ));

  // Init sweep within its bound
  localparam int unsigned SWEEP_LIMIT = SCRUB_ENTRIES / LIST_GROUPS + 1;

  logic [12:0] since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (!init_done) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  a_sweep_bound :
  assert property (!init_done |-> 32'(since_reset_q) < SWEEP_LIMIT);

  // A bad basket word never reaches a check, and a rebuild counts no outcome
  a_no_check_on_bad_word :
  assert property (fix_valid && (fix.op == FIX_CHECK) |-> !word_bad);
  a_rebuild_uncounted :
  assert property (fix_answer && (fix.op == FIX_CHECK) && fix_done[bank_sel].rebuild |=>
      !events[EV_SCRUB_PASS] && !events[EV_SCRUB_CORRECT]);
  a_rebuild_only_on_check :
  assert property (fix_answer && fix_done[bank_sel].rebuild |-> fix.op != FIX_ABORT);

  // The dollar group's rates are fixed at one
  a_dollar_rates :
  assert property (fix_valid && (fix.op == FIX_CHECK) |->
      (fix.groups[DOLLAR_GROUP].rate_bid == RATE_ONE) && (fix.groups[DOLLAR_GROUP].rate_ask == RATE_ONE));

  // Patrol write-backs never follow a host write to their row
  a_writeback_clean :
  assert property (patrol_write |-> !patrol_dirty);

  // Host writes store code words, broken only by an armed flip
  logic list_fixed;
  logic list_bad;
  logic basket_fixed;
  logic basket_bad;

  /* verilator lint_off PINCONNECTEMPTY */
  sng_secded_dec #(
      .DATA_W(SCRUB_ENTRY_W)
  ) u_list_dec (
      .code         (host_list_code),
      .data         (),
      .code_fixed   (),
      .corrected    (list_fixed),
      .uncorrectable(list_bad)
  );

  sng_secded_dec #(
      .DATA_W(SCRUB_BASKET_W)
  ) u_basket_dec (
      .code         (host_basket_code),
      .data         (),
      .code_fixed   (),
      .corrected    (basket_fixed),
      .uncorrectable(basket_bad)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_host_list_code :
  assert property (host_list_write && !host_flip |-> !list_fixed && !list_bad);
  a_host_basket_code :
  assert property (host_basket_write && !host_flip |-> !basket_fixed && !basket_bad);

  // Leg reads: only in an open pass, held until taken, answered only when asked, queues within depth
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_leg_in_pass :
    assert property (leg_req_valid[slice] |-> pass_open);
    a_leg_hold :
    assert property (leg_req_valid[slice] && !leg_req_ready[slice] |=>
        leg_req_valid[slice] && $stable(
        leg_req_leg
    ));
    a_leg_expected :
    assert property (leg_rsp_valid[slice] |-> leg_answered[slice] < leg_held[slice]);
    a_leg_depth :
    assert property (32'(leg_held[slice]) <= ROB_DEPTH);
    a_leg_index :
    assert property (leg_req_valid[slice] |-> 32'(leg_req_leg) < LEGS_PER_SLICE);
  end

  a_leg_one_slice :
  assert property ($onehot0(leg_req_valid));
  a_summed_bound :
  assert property (summed <= total);

endmodule

bind sng_scrubber sng_scrubber_chk #(
    .SHADOW_EN        (SHADOW_EN)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .host_req_valid   (host.req_valid),
    .host_req_ready   (host.req_ready),
    .host_rsp_valid   (host.rsp_valid),
    .fix_valid        (u_sequencer.fix_valid_q),
    .fix_taken        (u_sequencer.fix_taken),
    .fix              (u_sequencer.fix_q),
    .bank_sel         (u_sequencer.bank_sel),
    .fix_done_valid   (u_sequencer.fix_done_valid),
    .fix_done         (u_sequencer.fix_done),
    .pass_open        (u_sequencer.pass_open_q),
    .pass             (u_sequencer.pass_q),
    .set_sel          (wset.set_sel),
    .basket           (u_sequencer.basket_q),
    .basket_sel       (u_swap.basket_sel_q),
    .swap_active      (wset.swap_active),
    .barrier_clear    (u_sequencer.barrier_clear),
    .events           (events),
    .leg_req_valid    (leg_req_valid),
    .leg_req_ready    (leg_req_ready),
    .leg_req_leg      (leg_req_leg),
    .leg_rsp_valid    (leg_rsp_valid),
    .leg_held         (u_dot.held_q),
    .leg_answered     (u_dot.answered_q),
    .summed           (u_dot.summed_q),
    .total            (u_dot.total_q),
    .dot_start        (u_dot.begin_run),
    .fetch_take       (u_dot.fetch_take),
    .fetch_arrive     (u_dot.fetch_arrive),
    .fetch_count      (u_dot.fetch_count_q),
    .fetch_inflight   (u_dot.inflight_count),
    .window           (u_sequencer.window_q),
    .note_valid       (note.cmd_valid),
    .note_busy        (note.busy),
    .note_spoils_new  (u_sequencer.note_hit_new),
    .note_spoils_held (u_sequencer.note_hit_held),
    .note_hold        (note.hold),
    .note_cmd         (note.cmd),
    .held_cmd         (u_sequencer.held_cmd_q),
    .word_bad         (u_sequencer.word_bad_q),
    .patrol_write     (u_patrol.patrol_issue && u_patrol.patrol_writing),
    .patrol_dirty     (u_patrol.patrol_dirty_q),
    .host_list_write  (|u_tables.host_list_use && u_tables.host_write),
    .host_list_code   (u_tables.host_list_code),
    .host_basket_write(|u_tables.host_basket_use && u_tables.host_write),
    .host_basket_code (u_tables.host_basket_code),
    .host_flip        (host.req.flip.valid)
);
