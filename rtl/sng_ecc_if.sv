// ECC errors found by one unit, to the register block

interface sng_ecc_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  ecc_report_t [ECC_REPORTS-1:0] report;

  modport unit(output report);

  modport regs(input report);

endinterface
