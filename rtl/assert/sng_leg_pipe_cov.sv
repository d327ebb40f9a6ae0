// Leg pipeline cover points

module sng_leg_pipe_cov
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          read_valid,
    input read_stage_t                   read_stage,
    input filter_e                       verdict,
    input logic        [GAP_EPOCH_W-1:0] leg_epoch
);

  logic record;

  assign record = read_valid && read_stage.op == OP_RECORD;

  // Quote refused while its leg waits out a gap
  c_gap_suspect :
  cover property (@(posedge clk) disable iff (!rst_n) record && verdict == FILTER_SUSPECT);

  // Snapshot moves a leg to the channel's new gap epoch
  c_gap_snapshot_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    record && read_stage.body.rtype == REC_SNAPSHOT && verdict == FILTER_ACCEPT
    && read_stage.stamp != leg_epoch);

endmodule

bind sng_leg_pipe sng_leg_pipe_cov u_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_valid(s1_valid_q),
    .read_stage(s1_q),
    .verdict   (verdict),
    .leg_epoch (base.gap_epoch)
);
