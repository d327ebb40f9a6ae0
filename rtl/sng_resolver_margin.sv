// Trigger margin sign

module sng_resolver_margin
  import sng_pkg::*;
  import sng_resolver_pkg::*;
#(
    parameter bit SELL = 1'b0
) (
    input  logic                                    clk,
    input  logic                                    advance,
    input  logic signed [SCALED_W-1:0]              etf_scaled,
    input  logic signed [THRESH_W-1:0]              threshold,
    input  logic        [FX_GROUPS-1:0][CONV_W-1:0] groups,
    input  logic        [PRODUCT_ROWS-1:0][MARGIN_W-1:0] product_rows,
    output logic                                    holds
);

  localparam int unsigned LIMIT_W = SCALED_W + 1;
  localparam int unsigned SCALE_W = LIMIT_W + 28;
  localparam int unsigned DIGITS = 6;

  // Signed digits of 10^8 = 2^27 - 2^25 - 2^19 - 2^17 - 2^13 + 2^8
  localparam int unsigned DIGIT_SHIFT[DIGITS] = '{8, 13, 17, 19, 25, 27};
  localparam bit DIGIT_MINUS[DIGITS] = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0};

  // Stage 1: the limit is etf + threshold for buy and etf - threshold for sell
  logic [LIMIT_W-1:0] limit;
  logic [LIMIT_W-1:0] limit_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               limit_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_prefix_add #(
      .WIDTH(LIMIT_W)
  ) u_limit (
      .a        (LIMIT_W'(etf_scaled)),
      .b        (LIMIT_W'(threshold) ^ {LIMIT_W{SELL}}),
      .carry_in (SELL),
      .sum      (limit),
      .carry_out(limit_wrap)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      limit_q <= limit;
    end
  end

  // Stage 2: scale by 10^8, negated for buy, from shifted copies. Each inverted copy owes a one, and the ones go
  // in as a constant row.
  logic [DIGITS:0][SCALE_W-1:0] scale_terms;

  always_comb begin
    scale_terms[DIGITS] = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      scale_terms[digit] = SCALE_W'(signed'(limit_q)) << DIGIT_SHIFT[digit];
      if (DIGIT_MINUS[digit] == SELL) begin
        scale_terms[digit]  = ~scale_terms[digit];
        scale_terms[DIGITS] = scale_terms[DIGITS] + SCALE_W'(1);
      end
    end
  end

  logic [SCALE_W-1:0] scale_sum;
  logic [SCALE_W-1:0] scale_carry;
  logic [SCALE_W-1:0] scaled;
  logic [SCALE_W-1:0] scaled_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               scaled_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_csa_tree #(
      .TERMS(DIGITS + 1),
      .WIDTH(SCALE_W)
  ) u_scale_tree (
      .terms(scale_terms),
      .sum  (scale_sum),
      .carry(scale_carry)
  );

  sng_prefix_add #(
      .WIDTH(SCALE_W)
  ) u_scale (
      .a        (scale_sum),
      .b        (scale_carry),
      .carry_in (1'b0),
      .sum      (scaled),
      .carry_out(scaled_wrap)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      scaled_q <= scaled;
    end
  end

  // Stage 3: add the other groups and the new product's rows, negated for sell, to the scaled limit. The ones of
  // the negations go in as a constant row.
  localparam int unsigned TERMS = FX_GROUPS + PRODUCT_ROWS + 2;

  logic [TERMS-1:0][MARGIN_W-1:0] margin_terms;

  always_comb begin
    for (int group = 0; group < FX_GROUPS; group++) begin
      margin_terms[group] = MARGIN_W'(signed'(groups[group])) ^ {MARGIN_W{SELL}};
    end
    for (int row = 0; row < PRODUCT_ROWS; row++) begin
      margin_terms[FX_GROUPS+row] = product_rows[row] ^ {MARGIN_W{SELL}};
    end
    margin_terms[TERMS-2] = MARGIN_W'(signed'(scaled_q));
    margin_terms[TERMS-1] = SELL ? MARGIN_W'(FX_GROUPS + PRODUCT_ROWS) : '0;
  end

  logic [MARGIN_W-1:0] margin_sum;
  logic [MARGIN_W-1:0] margin_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MARGIN_W-1:0] margin;
  logic                margin_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_csa_tree #(
      .TERMS(TERMS),
      .WIDTH(MARGIN_W)
  ) u_margin_tree (
      .terms(margin_terms),
      .sum  (margin_sum),
      .carry(margin_carry)
  );

  // Only the sign is kept, so synthesis trims the adder to its carry network
  sng_prefix_add #(
      .WIDTH(MARGIN_W)
  ) u_margin (
      .a        (margin_sum),
      .b        (margin_carry),
      .carry_in (1'b0),
      .sum      (margin),
      .carry_out(margin_wrap)
  );

  assign holds = !margin[MARGIN_W-1];

endmodule
