// Frame controller broadcast to slices, banks and resolver

interface sng_ctl_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  slot_state_e [        SLOTS-1:0] slot_state;
  logic        [        SLOTS-1:0] slot_release;
  logic        [      EPOCH_W-1:0] epoch;
  logic        [       EPOCHS-1:0] drained;
  logic                            inhibit;
  logic                            gap_sweep;
  logic        [SWEEP_TOKEN_W-1:0] sweep_token;

  modport ctl(
      output slot_state,
      output slot_release,
      output epoch,
      output drained,
      output inhibit,
      output gap_sweep,
      output sweep_token
  );

  modport unit(
      input slot_state,
      input slot_release,
      input epoch,
      input drained,
      input inhibit,
      input gap_sweep,
      input sweep_token
  );

endinterface
