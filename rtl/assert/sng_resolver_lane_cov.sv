// Resolver lane cover points

module sng_resolver_lane_cov
  import sng_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input slot_state_e [SLOTS-1:0] slot_state,
    input logic                    evaluate,
    input logic        [SLOTS-1:0] slot_mask,
    input logic        [      1:0] fire,
    input logic                    full,
    input logic                    stage_valid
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

endmodule

bind sng_resolver_lane sng_resolver_lane_cov u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_state (slot_state),
    .evaluate   (s3_valid && advance),
    .slot_mask  (s3.slot_mask),
    .fire       (fire),
    .full       (full),
    .stage_valid(s3_valid)
);
