// Register access from the front end to one register group

interface sng_regs_access_if
  import sng_regs_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                  write;
  logic [REG_ADDR_W-1:0] write_addr;
  logic [REG_DATA_W-1:0] write_mask;
  logic [REG_DATA_W-1:0] write_bits;
  logic                  write_hit;
  logic [REG_ADDR_W-1:0] read_addr;
  logic                  read_hit;
  logic [REG_DATA_W-1:0] read_data;

  modport bus(
      output write,
      output write_addr,
      output write_mask,
      output write_bits,
      output read_addr,
      input write_hit,
      input read_hit,
      input read_data
  );

  modport target(
      input write,
      input write_addr,
      input write_mask,
      input write_bits,
      input read_addr,
      output write_hit,
      output read_hit,
      output read_data
  );

endinterface
