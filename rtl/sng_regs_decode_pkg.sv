// Register address decoding

package sng_regs_decode_pkg;

  import sng_regs_pkg::*;

  // Instance and event fields of a counter address
  localparam int unsigned GROUP_UNIT_W = 3;
  localparam int unsigned GROUP_EVENT_W = 4;

  function automatic logic is_register(input logic [REG_ADDR_W-1:0] addr, input logic [REG_ADDR_W-1:0] offset);
    return (addr | REG_ADDR_W'(3)) == (offset | REG_ADDR_W'(3));
  endfunction

  function automatic logic is_range(input logic [REG_ADDR_W-1:0] addr, input logic [REG_ADDR_W-1:0] first,
                                    input int unsigned words);
    return (addr >= first) && (32'(addr - first) < 4 * words);
  endfunction

endpackage
