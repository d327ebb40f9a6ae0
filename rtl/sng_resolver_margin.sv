// Trigger margin sign

module sng_resolver_margin
  import sng_pkg::*;
#(
    parameter bit SELL = 1'b0
) (
    input  logic                       clk,
    input  logic                       advance,
    input  logic        [   ACC_W-1:0] nav_sum,
    input  logic        [   ACC_W-1:0] nav_carry,
    input  logic signed [SCALED_W-1:0] etf_scaled,
    input  logic signed [THRESH_W-1:0] threshold,
    output logic                       holds
);

  localparam int unsigned MARGIN_W = ACC_W + 4;
  localparam int unsigned LOW_W = MARGIN_W / 2;
  localparam int unsigned HIGH_W = MARGIN_W - LOW_W;
  localparam int unsigned NAV_LOW_W = ACC_W / 2;
  localparam int unsigned NAV_HIGH_W = ACC_W - NAV_LOW_W;
  localparam int unsigned TOP_W = MARGIN_W - ACC_W;

  // Form buy as nav - etf - threshold and sell as etf - nav - threshold, with the NAV pair taken unsigned
  logic [MARGIN_W-1:0] sum_term;
  logic [MARGIN_W-1:0] carry_term;
  logic [MARGIN_W-1:0] etf_term;
  logic [MARGIN_W-1:0] threshold_term;

  localparam logic [MARGIN_W-1:0] NAV_FLIP = {MARGIN_W{SELL}};

  assign sum_term       = MARGIN_W'(nav_sum) ^ NAV_FLIP;
  assign carry_term     = MARGIN_W'(nav_carry) ^ NAV_FLIP;
  assign etf_term       = MARGIN_W'(etf_scaled) ^ ~NAV_FLIP;
  assign threshold_term = ~MARGIN_W'(threshold);

  // Compress four terms to two. The free carry LSBs and the adder carry-in supply the ones of the negations
  logic [MARGIN_W-1:0] first_sum;
  logic [MARGIN_W-1:0] second_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MARGIN_W-1:0] first_majority;
  logic [MARGIN_W-1:0] second_majority;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MARGIN_W-1:0] pair_sum;
  logic [MARGIN_W-1:0] pair_carry;

  assign first_sum = sum_term ^ carry_term ^ etf_term;
  assign first_majority = (sum_term & carry_term) | (sum_term & etf_term) | (carry_term & etf_term);
  assign second_sum = first_sum ^ {first_majority[MARGIN_W-2:0], 1'b1} ^ threshold_term;
  assign second_majority = (first_sum & {first_majority[MARGIN_W-2:0], 1'b1})
                         | (first_sum & threshold_term)
                         | ({first_majority[MARGIN_W-2:0], 1'b1} & threshold_term);
  assign pair_sum = second_sum;
  assign pair_carry = {second_majority[MARGIN_W-2:0], 1'b1};

  // Stage 1: low halves, keeping only their carries
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    LOW_W:0] low_total;
  logic [NAV_LOW_W:0] nav_low_total;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_total     = {1'b0, pair_sum[LOW_W-1:0]} + {1'b0, pair_carry[LOW_W-1:0]} + (LOW_W + 1)'(SELL);
  assign nav_low_total = {1'b0, nav_sum[NAV_LOW_W-1:0]} + {1'b0, nav_carry[NAV_LOW_W-1:0]};

  logic [    HIGH_W-1:0] high_sum;
  logic [    HIGH_W-1:0] high_carry;
  logic                  low_carry;
  logic [NAV_HIGH_W-1:0] nav_high_sum;
  logic [NAV_HIGH_W-1:0] nav_high_carry;
  logic                  nav_low_carry;

  always_ff @(posedge clk) begin
    if (advance) begin
      high_sum       <= pair_sum[MARGIN_W-1:LOW_W];
      high_carry     <= pair_carry[MARGIN_W-1:LOW_W];
      low_carry      <= low_total[LOW_W];
      nav_high_sum   <= nav_sum[ACC_W-1:NAV_LOW_W];
      nav_high_carry <= nav_carry[ACC_W-1:NAV_LOW_W];
      nav_low_carry  <= nav_low_total[NAV_LOW_W];
    end
  end

  // Stage 2: high halves
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  HIGH_W-1:0] high_total;
  logic [NAV_HIGH_W:0] nav_high_total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [         1:0] wrap;
  logic [   TOP_W-1:0] top;

  assign high_total = high_sum + high_carry + HIGH_W'(low_carry);
  assign nav_high_total = {1'b0, nav_high_sum} + {1'b0, nav_high_carry} + (NAV_HIGH_W + 1)'(nav_low_carry);

  // The NAV wraps at 2^80 and is signed there, so correct the top bits by its carry out and sign
  assign wrap = {1'b0, nav_high_total[NAV_HIGH_W]} + {1'b0, nav_high_total[NAV_HIGH_W-1]};
  if (SELL) begin : g_sell
    assign top = high_total[HIGH_W-1-:TOP_W] + TOP_W'(wrap);
  end else begin : g_buy
    assign top = high_total[HIGH_W-1-:TOP_W] - TOP_W'(wrap);
  end

  assign holds = !top[TOP_W-1];

endmodule
