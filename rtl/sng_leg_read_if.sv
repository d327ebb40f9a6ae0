// Scrub pass reads of one slice

interface sng_leg_read_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                   pass_open;
  logic      [PASS_W-1:0] pass;
  logic                   req_valid;
  logic                   req_ready;
  logic      [ LEG_W-1:0] req_leg;
  logic                   rsp_valid;
  leg_view_t              rsp;

  modport host(
      output pass_open,
      output pass,
      output req_valid,
      output req_leg,
      input req_ready,
      input rsp_valid,
      input rsp
  );

  modport slice(
      input pass_open,
      input pass,
      input req_valid,
      input req_leg,
      output req_ready,
      output rsp_valid,
      output rsp
  );

endinterface
