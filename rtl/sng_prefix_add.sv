// Parallel-prefix adder

module sng_prefix_add #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  // Generate and propagate of each level, bit 0 taking the carry in
  logic [LEVELS:0][WIDTH-1:0] generate_bits;
  // The last level's propagate is left for synthesis to remove
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][WIDTH-1:0] propagate_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ WIDTH-1:0]          half_sum;

  assign half_sum = a ^ b;

  always_comb begin
    generate_bits[0]     = a & b;
    propagate_bits[0]    = half_sum;
    generate_bits[0][0]  = (a[0] & b[0]) | (half_sum[0] & carry_in);
    propagate_bits[0][0] = 1'b0;
  end

  // Combine spans doubling in length at each level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned SPAN = 1 << level;
    for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
      if (bit_index >= SPAN) begin : g_merge
        assign generate_bits[level+1][bit_index] = generate_bits[level][bit_index]
            | (propagate_bits[level][bit_index] & generate_bits[level][bit_index-SPAN]);
        assign propagate_bits[level+1][bit_index] = propagate_bits[level][bit_index]
            & propagate_bits[level][bit_index-SPAN];
      end else begin : g_pass
        assign generate_bits[level+1][bit_index]  = generate_bits[level][bit_index];
        assign propagate_bits[level+1][bit_index] = propagate_bits[level][bit_index];
      end
    end
  end

  // Carry into each bit
  logic [WIDTH:0] carry;

  assign carry = {generate_bits[LEVELS], carry_in};
  assign sum = half_sum ^ carry[WIDTH-1:0];
  assign carry_out = carry[WIDTH];

endmodule
