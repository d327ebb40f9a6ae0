// Accumulator bank testbench harness

module sng_bank_harness
  import sng_pkg::*;
#(
    parameter int unsigned BANK = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [          2*SLOTS-1:0] slot_state,
    input  logic [            SLOTS-1:0] slot_release,
    input  logic [          EPOCH_W-1:0] epoch,
    input  logic                         upd_valid,
    input  logic [     $bits(upd_t)-1:0] upd_data,
    output logic                         upd_ready,
    input  logic                         fix_valid,
    input  logic [     $bits(fix_t)-1:0] fix_data,
    output logic                         fix_ready,
    output logic                         fix_done_valid,
    output logic [$bits(fix_done_t)-1:0] fix_done_data,
    input  logic                         bg_req_valid,
    input  logic [  $bits(bg_req_t)-1:0] bg_req_data,
    output logic                         bg_req_ready,
    output logic                         bg_rsp_valid,
    output logic [  $bits(bg_rsp_t)-1:0] bg_rsp_data,
    output logic                         eval_valid,
    output logic [    $bits(eval_t)-1:0] eval_data,
    input  logic                         eval_ready,
    output logic [           EPOCHS-1:0] busy,
    input  logic                         rebuild_all,
    output logic                         init_done
);

  typedef slot_state_e [SLOTS-1:0] slot_states_t;

  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(upd_t)
  ) upd_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_fix_if fix (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(eval_t)
  ) eval_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ctl.slot_state   = slot_states_t'(slot_state);
  assign ctl.slot_release = slot_release;
  assign ctl.epoch        = epoch;
  assign ctl.drained      = '0;
  assign ctl.inhibit      = 1'b0;
  assign ctl.gap_sweep    = 1'b0;
  assign ctl.sweep_token  = '0;

  assign upd_in.valid     = upd_valid;
  assign upd_in.data      = upd_t'(upd_data);
  assign upd_ready        = upd_in.ready;
  assign fix.req_valid    = fix_valid;
  assign fix.req          = fix_t'(fix_data);
  assign fix_ready        = fix.req_ready;
  assign fix_done_valid   = fix.done_valid;
  assign fix_done_data    = fix.done;
  assign bg.req_valid     = bg_req_valid;
  assign bg.req           = bg_req_t'(bg_req_data);
  assign bg_req_ready     = bg.req_ready;
  assign bg_rsp_valid     = bg.rsp_valid;
  assign bg_rsp_data      = bg.rsp;
  assign eval_valid       = eval_out.valid;
  assign eval_data        = eval_out.data;
  assign eval_out.ready   = eval_ready;
  assign busy             = drain.busy;

  sng_ecc_ctl_if ecc_ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ecc_ctl.inhibit     = 1'b0;
  assign ecc_ctl.rebuild_all = rebuild_all;

  sng_accum_bank #(
      .BANK(BANK)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctl      (ctl),
      .upd_in   (upd_in),
      .fix      (fix),
      .bg       (bg),
      .eval_out (eval_out),
      .drain    (drain),
      .ecc_ctl  (ecc_ctl),
      .init_done(init_done)
  );

endmodule
