// Ingress parser checks

module sng_ingress_parser_chk
  import sng_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic     [           AXIS_W-1:0] s_axis_tdata,
    input logic     [      AXIS_KEEP_W-1:0] s_axis_tkeep,
    input logic                             s_axis_tlast,
    input logic                             s_axis_tuser,
    input logic                             s_axis_tvalid,
    input logic                             s_axis_tready,
    input logic                             push,
    input logic     [           LANE_W-1:0] push_lane,
    input logic     [          FRAME_W-1:0] push_frame,
    input logic                             push_first,
    input logic                             fifo_full,
    input logic                             out_valid,
    input logic                             out_ready,
    input logic     [$bits(lane_rec_t)-1:0] out_data,
    input logic                             verdict_valid,
    input verdict_t                         verdict_data
);

  logic               open_q;
  logic [FRAME_W-1:0] frame_q;
  logic [FRAME_W-1:0] next_q;

  // Track the numbered frame that is waiting for its verdict
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      frame_q <= '0;
      next_q  <= '0;
    end else begin
      if (verdict_valid) begin
        open_q <= 1'b0;
      end
      if (push && push_first) begin
        open_q  <= 1'b1;
        frame_q <= push_frame;
        next_q  <= push_frame + 1'b1;
      end
    end
  end

  // Lane input holds its beat until taken
  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid
        && $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser}
  ));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // Record stream holds its record until taken
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !fifo_full);

  a_record_lane :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_lane == LANE_W'(LANE));

  // Numbers are taken in order, one frame at a time
  a_first_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && push_first |-> (!open_q || verdict_valid) && push_frame == next_q);

  a_record_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && !push_first |-> open_q && !verdict_valid && push_frame == frame_q);

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_valid |-> open_q && verdict_data.frame == frame_q && verdict_data.lane == LANE_W'(LANE));

  a_verdict_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_valid |-> verdict_data.kill == (verdict_data.reason != VR_COMMIT));

endmodule

bind sng_ingress_parser sng_ingress_parser_chk #(
    .LANE(LANE)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .push         (push),
    .push_lane    (push_rec.lane),
    .push_frame   (push_rec.frame),
    .push_first   (push_rec.frame_first),
    .fifo_full    (fifo_full),
    .out_valid    (fifo_valid),
    .out_ready    (rec_out.ready),
    .out_data     (fifo_data),
    .verdict_valid(verdict_valid_q),
    .verdict_data (verdict_q)
);
