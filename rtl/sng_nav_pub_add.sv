// Parallel-prefix adder

module sng_nav_pub_add #(
    parameter int unsigned WIDTH = 128
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [WIDTH-1:0] sum
);

  // Synthesis builds a plain + as a ripple chain, so the carries are formed here as a Kogge-Stone tree
  localparam int unsigned LEVELS = $clog2(WIDTH);

  // The last level's propagate bits and top generate bit are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][WIDTH-1:0] generate_bits;
  logic [LEVELS:0][WIDTH-1:0] propagate_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ WIDTH-1:0]          carry;

  // Form bit generate and propagate
  assign generate_bits[0]  = a & b;
  assign propagate_bits[0] = a ^ b;

  // Combine spans of doubling length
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

  // Add the carry into each bit, dropping the carry out of the top
  assign carry = {generate_bits[LEVELS][WIDTH-2:0], 1'b0};
  assign sum   = propagate_bits[0] ^ carry;

endmodule
