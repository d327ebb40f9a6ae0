// Carry-save 3:2 merge

module sng_csa_merge #(
    parameter int unsigned WIDTH = 80
) (
    input  logic [WIDTH-1:0] sum_in,
    input  logic [WIDTH-1:0] carry_in,
    input  logic [WIDTH-1:0] addend,
    output logic [WIDTH-1:0] sum_out,
    output logic [WIDTH-1:0] carry_out
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_out   = sum_in ^ carry_in ^ addend;
  assign majority  = (sum_in & carry_in) | (sum_in & addend) | (carry_in & addend);

  // Drop the top carry, so the pair wraps modulo 2^WIDTH
  assign carry_out = {majority[WIDTH-2:0], 1'b0};

endmodule
