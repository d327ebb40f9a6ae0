// Crossbar with flat stream ports

module sng_xbar_flat
  import sng_pkg::*;
#(
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic             [XBAR_PORTS-1:0] upd_in_valid,
    input  upd_t             [XBAR_PORTS-1:0] upd_in_data,
    output logic             [XBAR_PORTS-1:0] upd_in_ready,
    output logic             [     BANKS-1:0] upd_out_valid,
    output upd_t             [     BANKS-1:0] upd_out_data,
    input  logic             [     BANKS-1:0] upd_out_ready,
           sng_drain_if.unit                  drain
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

  for (genvar port = 0; port < XBAR_PORTS; port++) begin : g_in
    assign upd_in[port].valid = upd_in_valid[port];
    assign upd_in[port].data  = upd_in_data[port];
    assign upd_in_ready[port] = upd_in[port].ready;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_out
    assign upd_out_valid[bank] = upd_out[bank].valid;
    assign upd_out_data[bank]  = upd_out[bank].data;
    assign upd_out[bank].ready = upd_out_ready[bank];
  end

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

endmodule
