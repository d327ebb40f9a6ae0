// Ingress parser testbench harness

module sng_parser_harness
  import sng_pkg::*;
#(
    parameter int unsigned LANE = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         enable,
    input  logic                         lane_enable,
    input  logic                         vlan_required,
    input  logic [                 11:0] vlan_id,
    input  logic [                 15:0] udp_port,
    input  logic [                 15:0] max_frame_bytes,
    input  logic [                 15:0] frame_timeout,
    input  logic [             ID_W-1:0] hash_seed,
    input  logic [           AXIS_W-1:0] s_axis_tdata,
    input  logic [      AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                         s_axis_tlast,
    input  logic                         s_axis_tuser,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,
    output logic                         rec_valid,
    input  logic                         rec_ready,
    output logic [$bits(lane_rec_t)-1:0] rec_data,
    output logic                         verdict_valid,
    output logic [ $bits(verdict_t)-1:0] verdict_data,
    output logic [   EV_PARSE_COUNT-1:0] events
);

  cfg_t cfg;

  sng_stream_if #(
      .T(lane_rec_t)
  ) rec_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sng_pulse_if #(
      .T(verdict_t)
  ) verdict_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Drive this lane's settings and leave the others clear
  always_comb begin
    cfg                     = '0;
    cfg.lane_enable[LANE]   = lane_enable;
    cfg.vlan_required[LANE] = vlan_required;
    cfg.vlan_id[LANE]       = vlan_id;
    cfg.udp_port[LANE]      = udp_port;
    cfg.max_frame_bytes     = max_frame_bytes;
    cfg.frame_timeout       = frame_timeout;
    cfg.hash_seed           = hash_seed;
  end

  sng_ingress_parser #(
      .LANE(LANE)
  ) u_dut (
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
      .rec_out      (rec_if.src),
      .verdict      (verdict_if.src),
      .events       (events)
  );

  assign rec_valid     = rec_if.valid;
  assign rec_if.ready  = rec_ready;
  assign rec_data      = rec_if.data;
  assign verdict_valid = verdict_if.valid;
  assign verdict_data  = verdict_if.data;

endmodule
