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

  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows = INPUTS;
    for (int unsigned level = 0; level < levels; level++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (rows_after(levels) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  logic [VALUE_W-1:0] extended;
  // Rows past each level's count stay 0 and are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][INPUTS-1:0][VALUE_W-1:0] rows;
  /* verilator lint_on UNUSEDSIGNAL */

  assign extended = VALUE_W'(value);

  // Form the partial products
  for (genvar index = 0; index < PRICE_W - 1; index++) begin : g_product
    if (index == 1) begin : g_negate_one
      // The top rate bit weighs -2^31, so its row is inverted and its +1 rides in bit 0 of row 1, which is free
      assign rows[0][index] = (rate[index] ? (extended << index) : '0) | VALUE_W'(rate[PRICE_W-1]);
    end else begin : g_plain
      assign rows[0][index] = rate[index] ? (extended << index) : '0;
    end
  end
  assign rows[0][PRICE_W-1] = rate[PRICE_W-1] ? ~(extended << (PRICE_W - 1)) : '0;
  assign rows[0][PRICE_W]   = acc_sum;
  assign rows[0][PRICE_W+1] = acc_carry;

  // Compress three rows into two at every level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_after(level);
    localparam int unsigned TRIPLES = COUNT / 3;
    for (genvar triple = 0; triple < TRIPLES; triple++) begin : g_csa
      logic [VALUE_W-1:0] first;
      logic [VALUE_W-1:0] second;
      logic [VALUE_W-1:0] third;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [VALUE_W-1:0] majority;
      /* verilator lint_on UNUSEDSIGNAL */
      assign first = rows[level][3*triple];
      assign second = rows[level][3*triple+1];
      assign third = rows[level][3*triple+2];
      assign majority = (first & second) | (first & third) | (second & third);
      assign rows[level+1][2*triple] = first ^ second ^ third;
      assign rows[level+1][2*triple+1] = {majority[VALUE_W-2:0], 1'b0};
    end
    for (genvar rest = 3 * TRIPLES; rest < COUNT; rest++) begin : g_pass
      assign rows[level+1][2*TRIPLES+rest-3*TRIPLES] = rows[level][rest];
    end
    for (genvar spare = 2 * TRIPLES + COUNT - 3 * TRIPLES; spare < INPUTS; spare++) begin : g_spare
      assign rows[level+1][spare] = '0;
    end
  end

  assign sum   = rows[LEVELS][0];
  assign carry = rows[LEVELS][1];

endmodule
