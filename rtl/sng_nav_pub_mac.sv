// Carry-save multiply-accumulate of a group value and a rate

module sng_nav_pub_mac
  import sng_pkg::*;
(
    input  logic signed [  ACC_W-1:0] value,
    input  logic signed [PRICE_W-1:0] rate,
    input  logic        [VALUE_W-1:0] acc_sum,
    input  logic        [VALUE_W-1:0] acc_carry,
    output logic        [VALUE_W-1:0] sum,
    output logic        [VALUE_W-1:0] carry
);

  // One row per rate bit plus the two accumulator words, all modulo 2^VALUE_W
  localparam int unsigned INPUTS = PRICE_W + 2;

  logic [ VALUE_W-1:0]              extended;
  logic [  INPUTS-1:0][VALUE_W-1:0] rows;

  assign extended = VALUE_W'(value);

  // Form the partial products
  for (genvar index = 0; index < PRICE_W - 1; index++) begin : g_product
    if (index == 1) begin : g_negate_one
      // The top rate bit weighs -2^31, so its row is inverted and its +1 rides in bit 0 of row 1, which is free
      assign rows[index] = (rate[index] ? (extended << index) : '0) | VALUE_W'(rate[PRICE_W-1]);
    end else begin : g_plain
      assign rows[index] = rate[index] ? (extended << index) : '0;
    end
  end
  assign rows[PRICE_W-1] = rate[PRICE_W-1] ? ~(extended << (PRICE_W - 1)) : '0;
  assign rows[PRICE_W]   = acc_sum;
  assign rows[PRICE_W+1] = acc_carry;

  // Compress the rows to a carry-save pair
  sng_csa_tree #(
      .TERMS(INPUTS),
      .WIDTH(VALUE_W)
  ) u_tree (
      .terms(rows),
      .sum  (sum),
      .carry(carry)
  );

endmodule
