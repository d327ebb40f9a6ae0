// Leg issue cover points

module sng_leg_issue_cov
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill_granted,
    input logic undo_in_flight,
    input logic tick_waiting
);

  // Kill issued behind an undo still in the pipeline
  c_kill_undo_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) kill_granted && undo_in_flight);

  // Kill issued while the same leg's next tick waits
  c_kill_tick_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) kill_granted && tick_waiting);

endmodule

bind sng_leg_issue sng_leg_issue_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .kill_granted(grant_res && resolve_kill),
    .undo_in_flight((read_op.valid && read_op.op == OP_UNDO) || (write_op.valid && write_op.op == OP_UNDO)),
    .tick_waiting(rec_valid && !rec_killed && rec.leg == resolve_leg)
);
