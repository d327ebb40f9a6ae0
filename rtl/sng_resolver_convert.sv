// Group value conversion

module sng_resolver_convert
  import sng_pkg::*;
  import sng_resolver_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     advance,
    input  logic        [ ACC_W-1:0]                 value_sum,
    input  logic        [ ACC_W-1:0]                 value_carry,
    input  logic signed [PRICE_W-1:0]                rate_positive,
    input  logic signed [PRICE_W-1:0]                rate_negative,
    output logic        [PRODUCT_ROWS-1:0][MARGIN_W-1:0] product_rows,
    output logic        [ CONV_W-1:0]                product
);

  localparam int unsigned DIGITS = PRICE_W / 2;
  localparam int unsigned LOW_W = PRODUCT_LOW_W;
  localparam int unsigned HIGH_W = MARGIN_W - LOW_W;

  // Resolve the carry-save pair modulo 2^80 before anything reads its sign
  logic [ACC_W-1:0] value;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             value_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_prefix_add #(
      .WIDTH(ACC_W)
  ) u_value (
      .a        (value_sum),
      .b        (value_carry),
      .carry_in (1'b0),
      .sum      (value),
      .carry_out(value_wrap)
  );

  // Pick the rate by the value's sign
  logic signed [PRICE_W-1:0] rate;

  assign rate = value[ACC_W-1] ? rate_negative : rate_positive;

  // Booth digits of the rate, radix 4, over the margin width so that the rows stay exact modulo 2^MARGIN_W
  logic [PRICE_W:0] rate_bits;

  assign rate_bits = {rate, 1'b0};

  logic [MARGIN_W-1:0]              value_wide;
  logic [  DIGITS:0][MARGIN_W-1:0] partial;

  assign value_wide = MARGIN_W'(signed'(value));

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    logic                one;
    logic                two;
    logic                negative;
    logic [MARGIN_W-1:0] magnitude;

    assign one      = rate_bits[2*digit+1] ^ rate_bits[2*digit];
    assign two      = (rate_bits[2*digit+2] & ~rate_bits[2*digit+1] & ~rate_bits[2*digit])
                    | (~rate_bits[2*digit+2] & rate_bits[2*digit+1] & rate_bits[2*digit]);
    assign negative = rate_bits[2*digit+2];

    always_comb begin
      magnitude = '0;
      if (one) begin
        magnitude = value_wide;
      end else if (two) begin
        magnitude = {value_wide[MARGIN_W-2:0], 1'b0};
      end
      partial[digit] = (magnitude ^ {MARGIN_W{negative}}) << (2 * digit);
    end
  end

  // Add the ones of the negated digits as one more row
  always_comb begin
    partial[DIGITS] = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      partial[DIGITS][2*digit] = rate_bits[2*digit+2];
    end
  end

  logic [MARGIN_W-1:0] tree_sum;
  logic [MARGIN_W-1:0] tree_carry;

  sng_csa_tree #(
      .TERMS(DIGITS + 1),
      .WIDTH(MARGIN_W)
  ) u_tree (
      .terms(partial),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  logic [MARGIN_W-1:0] pair_sum;
  logic [MARGIN_W-1:0] pair_carry;

  always_ff @(posedge clk) begin
    if (advance) begin
      pair_sum   <= tree_sum;
      pair_carry <= tree_carry;
    end
  end

  // Stage 2: resolve the low half and keep its carry
  logic [ LOW_W-1:0] low;
  logic              low_carry;
  logic [ LOW_W-1:0] low_q;
  logic              low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;

  // Resolve the product's high half for both carries from the low half, so that stage 3 only selects
  localparam int unsigned PRODUCT_HIGH_W = CONV_W - LOW_W;

  logic [PRODUCT_HIGH_W-1:0] high_without;
  logic [PRODUCT_HIGH_W-1:0] high_with;
  logic [PRODUCT_HIGH_W-1:0] high_without_q;
  logic [PRODUCT_HIGH_W-1:0] high_with_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      wrap_without;
  logic                      wrap_with;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_prefix_add #(
      .WIDTH(LOW_W)
  ) u_low (
      .a        (pair_sum[LOW_W-1:0]),
      .b        (pair_carry[LOW_W-1:0]),
      .carry_in (1'b0),
      .sum      (low),
      .carry_out(low_carry)
  );

  sng_prefix_add #(
      .WIDTH(PRODUCT_HIGH_W)
  ) u_high_without (
      .a        (pair_sum[CONV_W-1:LOW_W]),
      .b        (pair_carry[CONV_W-1:LOW_W]),
      .carry_in (1'b0),
      .sum      (high_without),
      .carry_out(wrap_without)
  );

  sng_prefix_add #(
      .WIDTH(PRODUCT_HIGH_W)
  ) u_high_with (
      .a        (pair_sum[CONV_W-1:LOW_W]),
      .b        (pair_carry[CONV_W-1:LOW_W]),
      .carry_in (1'b1),
      .sum      (high_with),
      .carry_out(wrap_with)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      low_q          <= low;
      low_carry_q    <= low_carry;
      high_sum_q     <= pair_sum[MARGIN_W-1:LOW_W];
      high_carry_q   <= pair_carry[MARGIN_W-1:LOW_W];
      high_without_q <= high_without;
      high_with_q    <= high_with;
    end
  end

  // Stage 3: the margin takes the rows as they are, and the cache the resolved product
  assign product_rows[0] = {high_sum_q, low_q};
  assign product_rows[1] = {high_carry_q, LOW_W'(0)};
  assign product_rows[2] = MARGIN_W'(low_carry_q) << LOW_W;

  assign product = {low_carry_q ? high_with_q : high_without_q, low_q};

endmodule
