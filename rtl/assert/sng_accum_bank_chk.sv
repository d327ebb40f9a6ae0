// Accumulator bank checks

module sng_accum_bank_chk
  import sng_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       upd_take,
    input logic                       issue_eval,
    input logic        [BASKET_W-1:0] issue_basket,
    input upd_kind_e                  issue_kind,
    // Only the basket, kind, slot and mark are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input upd_t                       upd,
    input logic                       fix_take,
    input fix_t                       fix,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       fix_done_valid,
    input fix_done_t                  fix_done,
    input logic                       capture,
    input logic        [   SLOTS-1:0] slot_release,
    input slot_state_e [   SLOTS-1:0] slot_state,
    input logic                       stage0_counts,
    input logic        [  SLOT_W-1:0] stage0_slot,
    input logic                       stage1_counts,
    input logic        [  SLOT_W-1:0] stage1_slot,
    input logic        [BASKET_W-1:0] capture_basket,
    input logic                       bg_take,
    input logic                       bg_rsp_valid,
    input logic                       eval_valid,
    input logic                       eval_ready,
    input eval_t                      eval,
    input logic                       rebuild_all,
    input logic        [BANK_ROWS-1:0] rebuilding
);

  localparam int unsigned DEPTH = 4;

  // Track the accesses that evaluate, in order
  logic [DEPTH-1:0][BASKET_W-1:0] basket_queue;
  upd_kind_e [DEPTH-1:0]          kind_queue;
  logic [      1:0]               head;
  logic [      1:0]               tail;
  logic [      2:0]               outstanding;
  logic [      2:0]               bg_outstanding;
  logic                           eval_take;

  assign eval_take = eval_valid && eval_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head           <= '0;
      tail           <= '0;
      outstanding    <= '0;
      bg_outstanding <= '0;
    end else begin
      if (issue_eval) begin
        basket_queue[tail] <= issue_basket;
        kind_queue[tail]   <= issue_kind;
        tail               <= tail + 1'b1;
      end
      if (eval_take) begin
        head <= head + 1'b1;
      end
      outstanding    <= outstanding + 3'(issue_eval) - 3'(eval_take);
      bg_outstanding <= bg_outstanding + 3'(bg_take) - 3'(bg_rsp_valid);
    end
  end

  // Track pass commands in order, and the pass they leave open
  fix_op_e [   DEPTH-1:0]               fix_op_queue;
  logic    [   DEPTH-1:0][BASKET_W-1:0] fix_basket_queue;
  logic    [         1:0]               fix_head;
  logic    [         1:0]               fix_tail;
  logic    [         2:0]               fix_outstanding;
  logic                                 open_q;
  logic    [BASKET_W-1:0]               open_basket_q;
  logic                                 opening;

  assign opening = fix_done_valid && (fix_done.op == FIX_OPEN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_head        <= '0;
      fix_tail        <= '0;
      fix_outstanding <= '0;
      open_q          <= 1'b0;
      open_basket_q   <= '0;
    end else begin
      if (fix_take) begin
        fix_op_queue[fix_tail]     <= fix.op;
        fix_basket_queue[fix_tail] <= fix.basket;
        fix_tail                   <= fix_tail + 1'b1;
      end
      if (fix_done_valid) begin
        fix_head <= fix_head + 1'b1;
        if (fix_done.op == FIX_OPEN) begin
          open_q        <= 1'b1;
          open_basket_q <= fix_basket_queue[fix_head];
        end else begin
          open_q <= 1'b0;
        end
      end
      fix_outstanding <= fix_outstanding + 3'(fix_take) - 3'(fix_done_valid);
    end
  end

  // Every access that evaluates gives exactly one evaluation, in order
  a_eval_has_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_take |-> (outstanding != '0) && (eval.basket == basket_queue[head]) && (eval.kind == kind_queue[head]));

  a_no_lost_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (outstanding != '0 && !eval_valid) ##1 (outstanding != '0 && !eval_valid) |=> eval_valid);

  a_pipeline_depth :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 3'd3);

  // Every pass command gets exactly one answer, in order, and only a check reports a mismatch
  a_done_has_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_done_valid |-> (fix_outstanding != '0) && (fix_done.op == fix_op_queue[fix_head]));

  a_done_mismatch_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_done_valid && fix_done.mismatch |-> fix_done.op == FIX_CHECK);

  a_fix_depth :
  assert property (@(posedge clk) disable iff (!rst_n) fix_outstanding <= 3'd3);

  a_no_lost_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fix_outstanding != '0 && !fix_done_valid && !eval_valid) [* 3] |=> fix_done_valid || eval_valid);

  // A check closes a pass that is open
  a_check_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_done_valid && (fix_done.op == FIX_CHECK) |-> open_q && (open_basket_q == fix_basket_queue[fix_head]));

  // Updates are captured only while a pass is open, and only for its basket
  a_capture_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture |-> (open_q || opening) && (capture_basket == (opening ? fix_basket_queue[fix_head] : open_basket_q)));

  // Captures on consecutive cycles, and a check right behind a capture
  c_capture_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) capture ##1 capture);

  c_check_behind_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
    capture ##[1:2] (fix_done_valid && fix_done.op == FIX_CHECK));

  // A slot released while a pass is open, and a check right behind it
  c_release_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n) open_q && (slot_release != '0));
  c_check_behind_release :
  cover property (@(posedge clk) disable iff (!rst_n)
    (open_q && (slot_release != '0)) ##[1:8] (fix_done_valid && fix_done.op == FIX_CHECK));

  // A released slot restarts its counts in the cycle of its release. No update that counts for the slot may be
  // in the pipeline then, or arrive before the slot is taken again.
  logic [SLOTS-1:0] released_q;
  logic [SLOTS-1:0] slot_busy;
  logic             take_counts;

  assign take_counts = upd_take && (upd.order.spec || upd.kind == UPD_UNDO);

  always_comb begin
    slot_busy = '0;
    if (take_counts) begin
      slot_busy[upd.order.slot] = 1'b1;
    end
    if (stage0_counts) begin
      slot_busy[stage0_slot] = 1'b1;
    end
    if (stage1_counts) begin
      slot_busy[stage1_slot] = 1'b1;
    end
  end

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

  a_release_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_release & slot_busy) == '0);

  a_update_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_counts && released_q[upd.order.slot] && slot_state[upd.order.slot] == SLOT_FREE));

  a_bg_response :
  assert property (@(posedge clk) disable iff (!rst_n) bg_rsp_valid |-> bg_outstanding != '0);

  a_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) upd_take |-> basket_bank(
      upd.basket
  ) == BANK_W'(BANK));

  a_fix_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fix_take |-> basket_bank(
      fix.basket
  ) == BANK_W'(BANK));

  // A held evaluation stays stable, but for the bits of slots released meanwhile, which leave its masks
  eval_t eval_body;

  always_comb begin
    eval_body              = eval;
    eval_body.slot_mask    = '0;
    eval_body.slot_pending = '0;
  end

  a_eval_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_valid && !eval_ready |=> eval_valid && $stable(
      eval_body
  ));

  logic [SLOTS-1:0] kept_mask_q;
  logic [SLOTS-1:0] kept_pending_q;

  always_ff @(posedge clk) begin
    kept_mask_q    <= eval.slot_mask & ~slot_release;
    kept_pending_q <= eval.slot_pending & ~slot_release;
  end

  a_eval_mask_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_valid && !eval_ready |=> (eval.slot_mask == kept_mask_q) && (eval.slot_pending == kept_pending_q));

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_take || fix_take || bg_take) |-> init_done);

  // Clearing the uncorrectable status marks every basket, and a rebuild answers only an open or a check
  a_rebuild_all :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_all |=> &rebuilding);

  a_rebuild_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fix_done_valid && fix_done.rebuild |-> fix_done.op != FIX_ABORT);

  a_rebuild_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_all |=> !eval_valid || eval.rebuilding);

  // A basis update is committed and counts for no slot
  a_basis_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_take && upd.kind == UPD_BASIS |-> !upd.order.spec && !upd.slot_first);

  // The dollar group reads rate one, and only the last evaluation of a check or row write may fire
  a_dollar_rates :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_valid && (eval.group == GROUP_W'(DOLLAR_GROUP)) |-> (eval.values.rate_bid == RATE_ONE) &&
        (eval.values.rate_ask == RATE_ONE));

  a_refresh_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_valid |-> (eval.refresh_only == ((eval.kind == UPD_FIX) && (eval.clear_groups ||
        (eval.group != GROUP_W'(FX_GROUPS - 1))))));

  a_clear_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_valid && eval.clear_groups |-> (eval.kind == UPD_FIX) && (eval.group == GROUP_W'(DOLLAR_GROUP)));

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({upd_take, fix_take, bg_take}));

endmodule

bind sng_accum_bank sng_accum_bank_chk #(
    .BANK(BANK)
) u_accum_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .upd_take(upd_take),
    .issue_eval(advance && (upd_take || fix_take || bg_take || seq_active) && in_op.evaluate),
    .issue_basket(in_op.basket),
    .issue_kind(in_op.kind),
    .upd(upd),
    .fix_take(fix_take),
    .fix(fix_req),
    .fix_done_valid(fix.done_valid),
    .fix_done(fix.done),
    .capture(p1_valid && advance && capture_hit && (p1_op.op == sng_bank_pkg::OP_UPDATE)),
    .slot_release(ctl.slot_release),
    .slot_state(ctl.slot_state),
    .stage0_counts (p0_valid && (p0_op.op == sng_bank_pkg::OP_UPDATE) &&
        (p0_op.order.spec || p0_op.kind == UPD_UNDO)),
    .stage0_slot(p0_op.order.slot),
    .stage1_counts (p1_valid && (p1_op.op == sng_bank_pkg::OP_UPDATE) &&
        (p1_op.order.spec || p1_op.kind == UPD_UNDO)),
    .stage1_slot(p1_op.order.slot),
    .capture_basket(p1_op.basket),
    .bg_take(bg_take),
    .bg_rsp_valid(bg.rsp_valid),
    .eval_valid(eval_out.valid),
    .eval_ready(eval_out.ready),
    .eval(eval),
    .rebuild_all(ecc_ctl.rebuild_all),
    .rebuilding(rebuilding)
);
