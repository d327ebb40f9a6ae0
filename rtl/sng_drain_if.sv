// Work-in-flight report of one unit to the frame controller

interface sng_drain_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic [       EPOCHS-1:0] busy;
  logic                     inhibit_valid;
  logic [      EPOCH_W-1:0] inhibit_epoch;
  logic                     sweep_done;
  logic [SWEEP_TOKEN_W-1:0] sweep_token;

  modport unit(
      output busy,
      output inhibit_valid,
      output inhibit_epoch,
      output sweep_done,
      output sweep_token
  );

  modport ctl(
      input busy,
      input inhibit_valid,
      input inhibit_epoch,
      input sweep_done,
      input sweep_token
  );

endinterface
