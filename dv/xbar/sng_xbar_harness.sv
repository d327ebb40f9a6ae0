// Crossbar testbench harness

module sng_xbar_harness
  import sng_pkg::*;
#(
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64,
    localparam int unsigned UPD_W = $bits(upd_t)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [XBAR_PORTS-1:0]            in_valid,
    output logic [XBAR_PORTS-1:0]            in_ready,
    input  logic [XBAR_PORTS-1:0][UPD_W-1:0] in_data,
    output logic [     BANKS-1:0]            out_valid,
    input  logic [     BANKS-1:0]            out_ready,
    output logic [     BANKS-1:0][UPD_W-1:0] out_data,
    output logic [    EPOCHS-1:0]            busy
);

  sng_stream_if #(
      .T(upd_t)
  ) upd_in[XBAR_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sng_stream_if #(
      .T(upd_t)
  ) upd_out[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sng_drain_if drain (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar i = 0; i < XBAR_PORTS; i++) begin : g_in
    assign upd_in[i].valid = in_valid[i];
    assign upd_in[i].data = in_data[i];
    assign in_ready[i] = upd_in[i].ready;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_out
    assign out_valid[b] = upd_out[b].valid;
    assign out_data[b] = upd_out[b].data;
    assign upd_out[b].ready = out_ready[b];
  end

  assign busy = drain.busy;

  sng_xbar #(
      .SHARED(SHARED),
      .CAP   (CAP)
  ) u_xbar (
      .clk    (clk),
      .rst_n  (rst_n),
      .upd_in (upd_in),
      .upd_out(upd_out),
      .drain  (drain)
  );

  logic unused_drain;
  assign unused_drain = ^{drain.inhibit_valid, drain.inhibit_epoch, drain.sweep_done, drain.sweep_token};

endmodule
