// Resolver lane checks

module sng_resolver_lane_chk
  import sng_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       advance,
    input logic      [SLOTS-1:0]      slot_release,
    input logic                       evaluate,
    input logic      [SLOTS-1:0]      slot_mask,
    input logic      [SLOTS-1:0]      slot_pending,

    // Evaluation taken, the kind of the evaluation entering stage 2, and the decision in stage 4
    input logic                       accept,
    input eval_t                      eval,
    input logic                       refresh_only,
    input upd_kind_e                  entry_kind,
    input logic                       decide,
    input logic                       blocked,
    input logic                       rearm_blocked,
    input logic      [      1:0]      holds,
    input logic      [      1:0]      armed,
    input logic      [      1:0]      armed_next,
    input logic      [      1:0]      fire,
    input logic      [      1:0]      blocked_sides,

    // Open slots of the evaluation, and the slots each side's change hangs on before and after it
    input logic      [SLOTS-1:0]      spec_slots,
    input logic [1:0][SLOTS-1:0]      pending,
    input logic [1:0][SLOTS-1:0]      pending_next
);

  // Track the slots released since each stage's evaluation entered the lane
  logic [SLOTS-1:0] gone1_q;
  logic [SLOTS-1:0] gone2_q;
  logic [SLOTS-1:0] gone3_q;
  logic [SLOTS-1:0] gone4_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gone1_q <= '0;
      gone2_q <= '0;
      gone3_q <= '0;
      gone4_q <= '0;
    end else if (advance) begin
      gone1_q <= slot_release;
      gone2_q <= gone1_q | slot_release;
      gone3_q <= gone2_q | slot_release;
      gone4_q <= gone3_q | slot_release;
    end else begin
      gone1_q <= gone1_q | slot_release;
      gone2_q <= gone2_q | slot_release;
      gone3_q <= gone3_q | slot_release;
      gone4_q <= gone4_q | slot_release;
    end
  end

  // An evaluation never judges purity on a slot that was freed after its mask was read, because the slot may
  // belong to another frame by then. The bank clears the bit of a release before the evaluation enters the lane.
  a_mask_current :
  assert property (@(posedge clk) disable iff (!rst_n) evaluate |-> ((slot_mask | slot_pending) & gone4_q) == '0);

  // Follow the kind through stages 2 to 4 apart from the lane's own flags
  upd_kind_e kind2_q;
  upd_kind_e kind3_q;
  upd_kind_e kind4_q;
  logic      basis;

  always_ff @(posedge clk) begin
    if (advance) begin
      kind2_q <= entry_kind;
      kind3_q <= kind2_q;
      kind4_q <= kind3_q;
    end
  end

  assign basis = decide && kind4_q == UPD_BASIS;

  // Only a tick fires or counts as blocked
  a_only_tick_fires :
  assert property (@(posedge clk) disable iff (!rst_n) decide && fire != '0 |-> kind4_q == UPD_TICK);

  a_only_tick_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) blocked_sides != '0 |-> kind4_q == UPD_TICK);

  // Compare each side's pending slots with the evaluation's open slots
  logic [1:0] same_set;
  logic [1:0] changed;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      same_set[side] = (pending[side] == '0) || (pending[side] == spec_slots);
    end
  end

  assign changed = armed ^ armed_next;

  // A basis evaluation never disarms a side. It re-arms one whose condition is false, open slots or not, unless
  // the inhibit, a killed slot with a count or another pending slot set holds it.
  a_basis_keeps_armed :
  assert property (@(posedge clk) disable iff (!rst_n) basis |-> (armed & ~armed_next) == '0);

  a_basis_rearms :
  assert property (@(posedge clk) disable iff (!rst_n)
    basis && !rearm_blocked |-> (~holds & ~armed & same_set & ~armed_next) == '0);

  // A pending change hangs only on slots that are still open in the mask of a later evaluation of its basket
  for (genvar side = 0; side < 2; side++) begin : g_pending
    a_pending_inside :
    assert property (@(posedge clk) disable iff (!rst_n) decide |-> (pending[side] & ~spec_slots) == '0);
  end

  // Purity keeps every firing evaluation on the slot set of a pending change, so the set check can stay off the
  // fire path
  a_fire_same_set :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> (fire & ~same_set) == '0);

  // A side whose change hangs on another slot set is left as it is
  a_other_set_kept :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> (changed & ~same_set) == '0);

  // Every arm change hangs on the open slots of its evaluation
  for (genvar side = 0; side < 2; side++) begin : g_side
    a_change_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      decide && changed[side] |-> pending_next[side] == spec_slots);
  end

  // The dollar group always comes with unit rates
  a_dollar_rates :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && eval.group == GROUP_W'(DOLLAR_GROUP) |-> eval.values.rate_bid == RATE_ONE
                                                     && eval.values.rate_ask == RATE_ONE);

  // A refresh-only evaluation never fires, never counts as blocked and leaves the arm state alone
  a_refresh_silent :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_only |-> fire == '0 && blocked_sides == '0);

  // Basis evaluations that re-arm, that find an armed side whose condition holds, and whose re-arm is held
  c_basis_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) basis && (~armed & armed_next) != '0);

  c_basis_holds_armed :
  cover property (@(posedge clk) disable iff (!rst_n) basis && !blocked && (holds & armed) != '0);

  c_basis_rearm_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) basis && rearm_blocked && (~holds & ~armed) != '0);

  // Basis re-arm under an open slot
  c_basis_rearm_open_slot :
  cover property (@(posedge clk) disable iff (!rst_n) basis && spec_slots != '0 && (~armed & armed_next) != '0);

endmodule

bind sng_resolver_lane sng_resolver_lane_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .slot_release(slot_release),
    .evaluate    (s4_valid),
    .slot_mask   (s4.slot_mask),
    .slot_pending(s4.slot_pending),
    .accept      (eval_valid && eval_ready),
    .eval        (eval),
    .refresh_only(s4_valid && s4.refresh_only),
    .entry_kind  (s1.kind),
    .decide      (decide),
    .blocked     (blocked),
    .rearm_blocked(rearm_blocked),
    .holds       (holds),
    .armed       (armed),
    .armed_next  ({arm_next[1].armed, arm_next[0].armed}),
    .fire        (fire),
    .blocked_sides(blocked_sides),
    .spec_slots  (spec_slots),
    .pending     ({arm_resolved[s4_row][1].slots, arm_resolved[s4_row][0].slots}),
    .pending_next({arm_next[1].slots, arm_next[0].slots})
);
