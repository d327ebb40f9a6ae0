// Ingress parser with flat ports

module sng_ingress_parser_flat
  import sng_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  cfg_t                           cfg,
    input  logic                           enable,
    input  logic      [        AXIS_W-1:0] s_axis_tdata,
    input  logic      [   AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                           s_axis_tlast,
    input  logic                           s_axis_tuser,
    input  logic                           s_axis_tvalid,
    output logic                           s_axis_tready,
    output logic                           rec_out_valid,
    output lane_rec_t                      rec_out_data,
    input  logic                           rec_out_ready,
    output logic                           verdict_valid,
    output verdict_t                       verdict_data,
    output logic      [EV_PARSE_COUNT-1:0] events
);

  sng_stream_if #(
      .T(lane_rec_t)
  ) rec_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(verdict_t)
  ) verdict (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rec_out_valid = rec_out.valid;
  assign rec_out_data  = rec_out.data;
  assign rec_out.ready = rec_out_ready;
  assign verdict_valid = verdict.valid;
  assign verdict_data  = verdict.data;

  sng_ingress_parser #(
      .LANE(0)
  ) u_parser (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .enable       (enable),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .rec_out      (rec_out),
      .verdict      (verdict),
      .events       (events)
  );

endmodule
