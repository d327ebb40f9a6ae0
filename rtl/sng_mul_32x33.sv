// Pipelined 32x33 signed multiplier

module sng_mul_32x33 #(
    parameter int unsigned STAGES = 3
) (
    input  logic               clk,
    input  logic signed [31:0] a,
    input  logic signed [32:0] b,
    output logic signed [64:0] p
);

  localparam int unsigned HALF = 16;

  logic signed [33:0] low_low;
  logic signed [33:0] low_high;
  logic signed [33:0] high_low;
  logic signed [33:0] high_high;
  logic signed [33:0] low_low_q;
  logic signed [33:0] low_high_q;
  logic signed [33:0] high_low_q;
  logic signed [33:0] high_high_q;
  logic signed [64:0] lower_q;
  logic signed [64:0] upper_q;

  // Form four partial products from 16-bit halves of a and the low 16 and high 17 bits of b
  assign low_low   = $signed({1'b0, a[HALF-1:0]}) * $signed({1'b0, b[HALF-1:0]});
  assign low_high  = $signed({1'b0, a[HALF-1:0]}) * $signed(b[32:HALF]);
  assign high_low  = $signed(a[31:HALF]) * $signed({1'b0, b[HALF-1:0]});
  assign high_high = $signed(a[31:HALF]) * $signed(b[32:HALF]);

  always_ff @(posedge clk) begin
    low_low_q   <= low_low;
    low_high_q  <= low_high;
    high_low_q  <= high_low;
    high_high_q <= high_high;
  end

  // Add the cross terms to their neighbours
  always_ff @(posedge clk) begin
    lower_q <= 65'(low_low_q) + (65'(low_high_q) <<< HALF);
    upper_q <= (65'(high_low_q) <<< HALF) + (65'(high_high_q) <<< (2 * HALF));
  end

  // Add the two halves, or all four products in a two-stage build
  always_ff @(posedge clk) begin
    if (STAGES == 3) begin
      p <= lower_q + upper_q;
    end else begin
      p <= 65'(low_low_q) + (65'(low_high_q) <<< HALF) + (65'(high_low_q) <<< HALF) +
          (65'(high_high_q) <<< (2 * HALF));
    end
  end

  if (STAGES != 2 && STAGES != 3) begin : g_stages_check
    $error("sng_mul_32x33 takes two or three stages");
  end

endmodule
