// ECC status from the register block to the frame controller and the banks

interface sng_ecc_ctl_if (
    input logic clk,
    input logic rst_n
);

  logic inhibit;
  logic rebuild_all;

  modport regs(output inhibit, output rebuild_all);

  modport unit(input inhibit, input rebuild_all);

endinterface
