// Slice switch checks

module sng_slice_switch_chk
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic       [VENUES-1:0]              in_valid,
    input logic       [VENUES-1:0]              in_ready,
    input logic       [VENUES-1:0][SLICE_W-1:0] in_slice,
    input logic       [SLICES-1:0]              out_valid,
    input logic       [SLICES-1:0]              out_ready,
    input slice_rec_t [SLICES-1:0]              out_rec,
    input logic       [SLICES-1:0][        2:0] count_q
);

  // Queues never overflow and hold their head under backpressure
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assert property (@(posedge clk) disable iff (!rst_n) count_q[s] <= 3'(SLICE_QUEUE_DEPTH))
    else $error("slice queue %0d overflow", s);

    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[s] && !out_ready[s] |=> out_valid[s] && $stable(
        out_rec[s]
    ))
    else $error("slice %0d output changed under backpressure", s);
  end

  // Both venues into one queue only with room for both
  assert property (@(posedge clk) disable iff (!rst_n)
    &(in_valid & in_ready) && in_slice[0] == in_slice[1] |->
      count_q[in_slice[0]] <= 3'(SLICE_QUEUE_DEPTH - 2))
  else $error("two writes into a queue without room");

endmodule

bind sng_slice_switch sng_slice_switch_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_slice (in_slice),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_rec  (out_rec),
    .count_q  (count_q)
);
