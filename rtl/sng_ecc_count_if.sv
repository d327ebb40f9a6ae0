// ECC counter clears and reads from the counter decode

interface sng_ecc_count_if
  import sng_regs_pkg::*;
  import sng_regs_decode_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                    clear_all;
  logic                    clear_one;
  logic [GROUP_UNIT_W-1:0] clear_unit;
  logic                    clear_event;
  logic [GROUP_UNIT_W-1:0] read_unit;
  logic                    read_event;
  logic [   COUNTER_W-1:0] read_count;

  modport decode(
      output clear_all,
      output clear_one,
      output clear_unit,
      output clear_event,
      output read_unit,
      output read_event,
      input read_count
  );

  modport group(
      input clear_all,
      input clear_one,
      input clear_unit,
      input clear_event,
      input read_unit,
      input read_event,
      output read_count
  );

endinterface
