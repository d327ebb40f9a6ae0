// Resolver lane checks

module sng_resolver_lane_chk
  import sng_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             advance,
    input logic [SLOTS-1:0] slot_release,
    input logic             evaluate,
    input logic [SLOTS-1:0] slot_mask,
    input logic [SLOTS-1:0] slot_pending
);

  // Track the slots released since each stage's evaluation entered the lane
  logic [SLOTS-1:0] gone1_q;
  logic [SLOTS-1:0] gone2_q;
  logic [SLOTS-1:0] gone3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gone1_q <= '0;
      gone2_q <= '0;
      gone3_q <= '0;
    end else if (advance) begin
      gone1_q <= slot_release;
      gone2_q <= gone1_q | slot_release;
      gone3_q <= gone2_q | slot_release;
    end else begin
      gone1_q <= gone1_q | slot_release;
      gone2_q <= gone2_q | slot_release;
      gone3_q <= gone3_q | slot_release;
    end
  end

  // An evaluation never judges purity on a slot that was freed after its mask was read, because the slot may
  // belong to another frame by then. The bank clears the bit of a release before the evaluation enters the lane.
  a_mask_current :
  assert property (@(posedge clk) disable iff (!rst_n) evaluate |-> ((slot_mask | slot_pending) & gone3_q) == '0);

endmodule

bind sng_resolver_lane sng_resolver_lane_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .slot_release(slot_release),
    .evaluate    (s3_valid),
    .slot_mask   (s3.slot_mask),
    .slot_pending(s3.slot_pending)
);
