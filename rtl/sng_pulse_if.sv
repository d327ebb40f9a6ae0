// One-cycle message without backpressure

interface sng_pulse_if #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n
);

  logic valid;
  T     data;

  modport src(output valid, output data);

  modport dst(input valid, input data);

endinterface
