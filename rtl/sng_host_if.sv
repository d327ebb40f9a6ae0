// Table access from the register block to one unit

interface sng_host_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic      req_valid;
  logic      req_ready;
  host_req_t req;
  logic      rsp_valid;
  host_rsp_t rsp;

  modport host(output req_valid, output req, input req_ready, input rsp_valid, input rsp);

  modport unit(input req_valid, input req, output req_ready, output rsp_valid, output rsp);

endinterface
