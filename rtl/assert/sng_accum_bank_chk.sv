// Accumulator bank checks

module sng_accum_bank_chk
  import sng_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic  clk,
    input logic  rst_n,
    input logic  init_done,
    input logic  upd_take,
    // Only the basket and kind are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input upd_t  upd,
    input logic  fix_take,
    input fix_t  fix,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  bg_take,
    input logic  bg_rsp_valid,
    input logic  eval_valid,
    input logic  eval_ready,
    input eval_t eval
);

  localparam int unsigned DEPTH = 4;

  // Track accepted updates and fixes in order
  logic [DEPTH-1:0][BASKET_W-1:0] basket_queue;
  logic [DEPTH-1:0][         1:0] kind_queue;
  logic [      1:0]               head;
  logic [      1:0]               tail;
  logic [      2:0]               outstanding;
  logic [      2:0]               bg_outstanding;
  logic                           eval_take;

  assign eval_take = eval_valid && eval_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head           <= '0;
      tail           <= '0;
      outstanding    <= '0;
      bg_outstanding <= '0;
    end else begin
      if (upd_take || fix_take) begin
        basket_queue[tail] <= upd_take ? upd.basket : fix.basket;
        kind_queue[tail]   <= upd_take ? upd.kind : UPD_FIX;
        tail               <= tail + 1'b1;
      end
      if (eval_take) begin
        head <= head + 1'b1;
      end
      outstanding    <= outstanding + 3'(upd_take || fix_take) - 3'(eval_take);
      bg_outstanding <= bg_outstanding + 3'(bg_take) - 3'(bg_rsp_valid);
    end
  end

  // Every accepted update gives exactly one evaluation, in order
  a_eval_has_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_take |-> (outstanding != '0) && (eval.basket == basket_queue[head]) && (eval.kind == kind_queue[head]));

  a_no_lost_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (outstanding != '0 && !eval_valid) ##1 (outstanding != '0 && !eval_valid) |=> eval_valid);

  a_pipeline_depth :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 3'd3);

  a_bg_response :
  assert property (@(posedge clk) disable iff (!rst_n) bg_rsp_valid |-> bg_outstanding != '0);

  a_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) upd_take |-> basket_bank(
      upd.basket
  ) == BANK_W'(BANK));

  a_eval_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    eval_valid && !eval_ready |=> eval_valid && $stable(
      eval
  ));

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_take || fix_take || bg_take) |-> init_done);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({upd_take, fix_take, bg_take}));

endmodule

bind sng_accum_bank sng_accum_bank_chk #(
    .BANK(BANK)
) u_accum_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .upd_take    (upd_take),
    .upd         (upd),
    .fix_take    (fix_take),
    .fix         (fix),
    .bg_take     (bg_take),
    .bg_rsp_valid(bg.rsp_valid),
    .eval_valid  (eval_out.valid),
    .eval_ready  (eval_out.ready),
    .eval        (eval)
);
