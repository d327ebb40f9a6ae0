// Table commands seen by the scrubber, from the register block

interface sng_table_note_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic      cmd_valid;
  host_req_t cmd;
  logic      busy;
  logic      hold;

  modport regs(output cmd_valid, output cmd, output busy, input hold);

  modport scrubber(input cmd_valid, input cmd, input busy, output hold);

endinterface
