// Frame controller cover points

module sng_frame_ctl_cov
  import sng_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input slot_state_e [ SLOTS-1:0] slot_state,
    input logic                     window_full,
    input logic                     gap_sweep,
    input logic        [VENUES-1:0] take_valid,
    input logic        [VENUES-1:0] take_verdict,
    input logic        [VENUES-1:0] take_judged,
    input logic        [ SLOTS-1:0] take_pending,
    input logic        [ SLOTS-1:0] slot_free_now
);

  slot_state_e [SLOTS-1:0] last_state_q;
  logic                    all_taken;

  // Slot transitions, the old state in the high bits
  covergroup cg_slot_move with function sample (slot_state_e from_state, slot_state_e to_state);
    cp_move: coverpoint {
      from_state, to_state
    } {
      bins take = {{SLOT_FREE, SLOT_SPEC}};
      bins take_committed = {{SLOT_FREE, SLOT_COMMIT}};
      bins take_killed = {{SLOT_FREE, SLOT_KILL}};
      bins commit = {{SLOT_SPEC, SLOT_COMMIT}};
      bins kill = {{SLOT_SPEC, SLOT_KILL}};
      bins free_committed = {{SLOT_COMMIT, SLOT_FREE}};
      bins free_killed = {{SLOT_KILL, SLOT_FREE}};
    }
  endgroup

  cg_slot_move u_slot_move = new();

  // Track each slot's state
  always @(posedge clk) begin
    if (!rst_n) begin
      last_state_q <= {SLOTS{SLOT_FREE}};
    end else begin
      last_state_q <= slot_state;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_state[slot] != last_state_q[slot]) begin
          u_slot_move.sample(last_state_q[slot], slot_state[slot]);
        end
      end
    end
  end

  // Every slot taken at once
  always_comb begin
    all_taken = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_state[slot] == SLOT_FREE) begin
        all_taken = 1'b0;
      end
    end
  end

  c_slots_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) all_taken);

  // Every drain epoch in use
  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) window_full);

  // Take reports with the verdict of the take cycle, with one arriving beside the report, and both venues at once
  c_take_verdict_early :
  cover property (@(posedge clk) disable iff (!rst_n) |(take_valid & take_verdict));

  c_take_verdict_late :
  cover property (@(posedge clk) disable iff (!rst_n) |(take_valid & ~take_verdict & take_judged));

  c_take_both :
  cover property (@(posedge clk) disable iff (!rst_n) &take_valid);

  // A pending take holds back the last slot that reads free
  c_take_last_free :
  cover property (@(posedge clk) disable iff (!rst_n) take_pending != '0 && slot_free_now == '0);

  // Gap sweep started and finished
  c_gap_sweep_done :
  cover property (@(posedge clk) disable iff (!rst_n) gap_sweep ##1 !gap_sweep);

endmodule

bind sng_frame_ctl sng_frame_ctl_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_state   (slot_q),
    .window_full  (window_full),
    .gap_sweep    (sweep_q),
    .take_valid   ({track.take[1].valid, track.take[0].valid}),
    .take_verdict ({track.take[1].verdict, track.take[0].verdict}),
    .take_judged  (take_judged),
    .take_pending (take_pending),
    .slot_free_now(slot_free)
);
