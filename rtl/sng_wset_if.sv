// Weight-set selection broadcast from the scrubber to the fan-out engines

interface sng_wset_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic [BASKETS-1:0] set_sel;
  logic               swap_active;

  modport ctl(output set_sel, output swap_active);

  modport engine(input set_sel, input swap_active);

endinterface
