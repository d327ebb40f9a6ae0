// Group value conversion

module sng_resolver_convert
  import sng_pkg::*;
(
    input  logic                     clk,
    input  logic                     advance,
    input  logic        [ ACC_W-1:0] value_sum,
    input  logic        [ ACC_W-1:0] value_carry,
    input  logic signed [PRICE_W-1:0] rate_positive,
    input  logic signed [PRICE_W-1:0] rate_negative,
    output logic signed [ CONV_W-1:0] product
);

  localparam int unsigned DIGITS = PRICE_W / 2;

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

  // Booth digits of the rate, radix 4
  logic [PRICE_W:0] rate_bits;

  assign rate_bits = {rate, 1'b0};

  logic [  CONV_W-1:0] value_wide;
  logic [DIGITS:0][CONV_W-1:0] partial;

  assign value_wide = CONV_W'(signed'(value));

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    logic             one;
    logic             two;
    logic             negative;
    logic [CONV_W-1:0] magnitude;

    assign one      = rate_bits[2*digit+1] ^ rate_bits[2*digit];
    assign two      = (rate_bits[2*digit+2] & ~rate_bits[2*digit+1] & ~rate_bits[2*digit])
                    | (~rate_bits[2*digit+2] & rate_bits[2*digit+1] & rate_bits[2*digit]);
    assign negative = rate_bits[2*digit+2];

    always_comb begin
      magnitude = '0;
      if (one) begin
        magnitude = value_wide;
      end else if (two) begin
        magnitude = {value_wide[CONV_W-2:0], 1'b0};
      end
      partial[digit] = (magnitude ^ {CONV_W{negative}}) << (2 * digit);
    end
  end

  // Add the ones of the negated digits as one more row
  always_comb begin
    partial[DIGITS] = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      partial[DIGITS][2*digit] = rate_bits[2*digit+2];
    end
  end

  logic [CONV_W-1:0] tree_sum;
  logic [CONV_W-1:0] tree_carry;

  sng_csa_tree #(
      .TERMS(DIGITS + 1),
      .WIDTH(CONV_W)
  ) u_tree (
      .terms(partial),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  // Stage 2: resolve the product
  logic [CONV_W-1:0] pair_sum;
  logic [CONV_W-1:0] pair_carry;
  logic [CONV_W-1:0] total;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              total_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (advance) begin
      pair_sum   <= tree_sum;
      pair_carry <= tree_carry;
    end
  end

  sng_prefix_add #(
      .WIDTH(CONV_W)
  ) u_total (
      .a        (pair_sum),
      .b        (pair_carry),
      .carry_in (1'b0),
      .sum      (total),
      .carry_out(total_wrap)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      product <= total;
    end
  end

endmodule
