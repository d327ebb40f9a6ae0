// Leg issue cover points

module sng_leg_issue_cov
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill_granted,
    input logic kill_waiting,
    input logic undo_in_flight,
    input logic tick_waiting,
    input logic scan_skipped
);

  // Kill issued behind an undo still in the pipeline
  c_kill_undo_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) kill_granted && undo_in_flight);

  // Kill issued while the same leg's next tick waits
  c_kill_tick_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) kill_granted && tick_waiting);

  // Scanner skips the leg of a waiting kill
  c_kill_scan_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) kill_waiting && scan_skipped);

endmodule

bind sng_leg_issue sng_leg_issue_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .kill_granted(grant_res && resolve_kill),
    .kill_waiting(resolve_valid && resolve_kill),
    .undo_in_flight((read_op.valid && read_op.op == OP_UNDO) || (write_op.valid && write_op.op == OP_UNDO)),
    .tick_waiting(rec_valid && !rec_killed && rec.leg == resolve_leg),
    .scan_skipped(scan_skip && scan_leg == resolve_leg)
);
