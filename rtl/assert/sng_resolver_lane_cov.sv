// Resolver lane cover points

module sng_resolver_lane_cov
  import sng_pkg::*;
  import sng_resolver_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input slot_state_e [SLOTS-1:0]                slot_state,
    input logic                                   evaluate,
    input logic        [SLOTS-1:0]                slot_mask,
    input logic        [1:0]                      fire,
    input logic                                   full,
    input logic                                   stage_valid,

    // Product cache traffic
    input logic                                   cache_write,
    input logic                                   cache_forward,
    input logic                                   clear_groups,
    input logic                                   refresh_only,
    input logic        [GROUP_W-1:0]              group,

    // Conversion of the group in stage 1
    input logic                                   convert,
    input logic                                   bid_negative,
    input logic                                   ask_negative,
    input logic                                   rates_differ,

    // Arming of the evaluated row, and every row's arm state before and after settling
    input logic                                   decide,
    input logic        [ROW_W-1:0]                row,
    input logic                                   own_valid,
    input logic        [SLOTS-1:0]                spec_slots,
    input logic        [1:0]                      rearm,
    input logic        [1:0][SLOTS-1:0]           pending,
    input arm_t        [BANK_ROWS-1:0][1:0]       arm,
    input arm_t        [BANK_ROWS-1:0][1:0]       arm_resolved
);

  // States of the slots an evaluation depends on
  covergroup cg_eval_slot with function sample (slot_state_e state);
    cp_state: coverpoint state {
      bins free = {SLOT_FREE};
      bins spec = {SLOT_SPEC};
      bins commit = {SLOT_COMMIT};
      bins kill = {SLOT_KILL};
    }
  endgroup

  cg_eval_slot u_eval_slot = new();

  // Sample each slot in the evaluated row's mask
  always @(posedge clk) begin
    if (rst_n && evaluate) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_mask[slot]) begin
          u_eval_slot.sample(slot_state[slot]);
        end
      end
    end
  end

  // Buy and sell fired by one evaluation
  c_buy_and_sell :
  cover property (@(posedge clk) disable iff (!rst_n) evaluate && fire == 2'b11);

  // Trigger queue full
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  // Evaluation held by the full queue
  c_queue_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n) full && stage_valid);

  // Cache forwarding to the next evaluation of a basket, group clears and refresh-only writes
  c_cache_forward :
  cover property (@(posedge clk) disable iff (!rst_n) cache_forward);

  c_cache_forward_foreign :
  cover property (@(posedge clk) disable iff (!rst_n) cache_forward && cache_write && group != '0);

  c_clear_groups :
  cover property (@(posedge clk) disable iff (!rst_n) cache_write && clear_groups);

  c_refresh_only :
  cover property (@(posedge clk) disable iff (!rst_n) cache_write && refresh_only);

  // Negative bid converted at the ask rate, and negative ask at the bid rate
  c_convert_bid_at_ask :
  cover property (@(posedge clk) disable iff (!rst_n) convert && bid_negative && rates_differ);

  c_convert_ask_at_bid :
  cover property (@(posedge clk) disable iff (!rst_n) convert && ask_negative && rates_differ);

  // Mark the sides whose provisional change is a re-arm by an evaluation without a slot of its own
  logic [BANK_ROWS-1:0][1:0] slotless;
  logic                      slotless_kept;
  logic                      slotless_reversed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slotless <= '0;
    end else if (decide) begin
      for (int side = 0; side < 2; side++) begin
        if (rearm[side] || fire[side]) begin
          slotless[row][side] <= rearm[side] && !own_valid && (spec_slots != '0);
        end
      end
    end
  end

  // Find marked changes that settle this cycle
  logic [SLOTS-1:0] slot_kill;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_kill[slot] = (slot_state[slot] == SLOT_KILL);
    end
  end

  always_comb begin
    slotless_kept     = 1'b0;
    slotless_reversed = 1'b0;
    for (int index = 0; index < BANK_ROWS; index++) begin
      for (int side = 0; side < 2; side++) begin
        if (slotless[index][side] && (arm[index][side].slots != '0) && (arm_resolved[index][side].slots == '0)) begin
          if ((arm[index][side].slots & slot_kill) != '0) begin
            slotless_reversed = 1'b1;
          end else begin
            slotless_kept = 1'b1;
          end
        end
      end
    end
  end

  // Slotless provisional re-arm kept on commit and reversed on a kill
  c_slotless_rearm_kept :
  cover property (@(posedge clk) disable iff (!rst_n) slotless_kept);

  c_slotless_rearm_reversed :
  cover property (@(posedge clk) disable iff (!rst_n) slotless_reversed);

  // Pending change meeting an evaluation with more open slots
  c_pending_meets_larger :
  cover property (@(posedge clk) disable iff (!rst_n)
    decide && ((pending[0] != '0) && ((spec_slots & ~pending[0]) != '0)
               || (pending[1] != '0) && ((spec_slots & ~pending[1]) != '0)));

endmodule

bind sng_resolver_lane sng_resolver_lane_cov u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_state (slot_state),
    .evaluate   (decide),
    .slot_mask  (s4.slot_mask),
    .fire       (fire),
    .full       (full),
    .stage_valid(s4_valid),
    .cache_write  (s3_valid && advance),
    .cache_forward(u_cache.forward),
    .clear_groups (s3.clear_groups),
    .refresh_only (s3.refresh_only),
    .group        (s3.group),
    .convert      (s1_valid && advance),
    .bid_negative (u_convert_bid.value[ACC_W-1]),
    .ask_negative (u_convert_ask.value[ACC_W-1]),
    .rates_differ (s1.values.rate_bid != s1.values.rate_ask),
    .decide      (decide),
    .row         (s4_row),
    .own_valid   (own_valid),
    .spec_slots  (spec_slots),
    .rearm       (rearm),
    .pending     ({arm_resolved[s4_row][1].slots, arm_resolved[s4_row][0].slots}),
    .arm         (arm),
    .arm_resolved(arm_resolved)
);
