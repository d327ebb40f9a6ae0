// Patrol access to the scrubber tables

interface sng_scrub_patrol_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                           issue;
  logic                           forced;
  logic                           writing;
  logic                           basket;
  logic [                    0:0] set;
  logic [       SCRUB_ADDR_W-1:0] addr;
  logic [SCRUB_BASKET_CODE_W-1:0] code;
  logic                           free;
  logic                           arrive;
  logic                           corrected;
  logic [SCRUB_BASKET_CODE_W-1:0] fixed;
  logic                           host_write;

  modport patrol(
      output issue,
      output forced,
      output writing,
      output basket,
      output set,
      output addr,
      output code,
      input free,
      input arrive,
      input corrected,
      input fixed,
      input host_write
  );

  modport tables(
      input issue,
      input forced,
      input writing,
      input basket,
      input set,
      input addr,
      input code,
      output free,
      output arrive,
      output corrected,
      output fixed,
      output host_write
  );

endinterface
