// Symbol lookup testbench harness

module sng_symbol_lookup_harness
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       in_valid,
    output logic       in_ready,
    input  slice_rec_t in_data,

    output logic     out_valid,
    input  logic     out_ready,
    output leg_rec_t out_data,

    input  logic      host_req_valid,
    output logic      host_req_ready,
    input  host_req_t host_req,
    output logic      host_rsp_valid,
    output host_rsp_t host_rsp,

    input logic [15:0] patrol_interval,

    output logic        [        EPOCHS-1:0] busy,
    output logic        [EV_SLICE_COUNT-1:0] events,
    output ecc_report_t [   ECC_REPORTS-1:0] ecc_report,
    output logic                             init_done
);

  sng_stream_if #(
      .T(slice_rec_t)
  ) rec_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(leg_rec_t)
  ) rec_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_host_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the flat ports
  assign rec_in.valid = in_valid;
  assign rec_in.data = in_data;
  assign in_ready = rec_in.ready;
  assign out_valid = rec_out.valid;
  assign out_data = rec_out.data;
  assign rec_out.ready = out_ready;
  assign host.req_valid = host_req_valid;
  assign host.req = host_req;
  assign host_req_ready = host.req_ready;
  assign host_rsp_valid = host.rsp_valid;
  assign host_rsp = host.rsp;
  assign busy = drain.busy;

  sng_ecc_if ecc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cfg_t cfg;

  // Set only the patrol interval of the configuration
  always_comb begin
    cfg = '0;
    cfg.patrol_interval = patrol_interval;
  end

  assign ecc_report = ecc.report;

  sng_symbol_lookup u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .rec_in   (rec_in),
      .rec_out  (rec_out),
      .host     (host),
      .drain    (drain),
      .ecc      (ecc),
      .events   (events),
      .init_done(init_done)
  );

endmodule
