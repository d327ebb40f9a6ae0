// Scrub pass commands from the scrubber to one bank

interface sng_fix_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic      req_valid;
  logic      req_ready;
  fix_t      req;
  logic      done_valid;
  fix_done_t done;

  modport scrubber(output req_valid, output req, input req_ready, input done_valid, input done);

  modport bank(input req_valid, input req, output req_ready, output done_valid, output done);

endinterface
