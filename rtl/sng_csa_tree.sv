// Carry-save compressor tree

module sng_csa_tree #(
    parameter int unsigned TERMS = 3,
    parameter int unsigned WIDTH = 64
) (
    input  logic [TERMS-1:0][WIDTH-1:0] terms,
    output logic [      WIDTH-1:0]      sum,
    output logic [      WIDTH-1:0]      carry
);

  // Count the rows left after each level of 3:2 counters
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows = (TERMS < 2) ? 2 : TERMS;
    for (int unsigned level = 0; level < levels; level++) begin
      if (rows > 2) begin
        rows = 2 * (rows / 3) + rows % 3;
      end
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
  localparam int unsigned MAX_ROWS = (TERMS < 2) ? 2 : TERMS;

  // Rows past the count of each level stay at zero and are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][MAX_ROWS-1:0][WIDTH-1:0] rows;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad a single term with a zero row
  for (genvar row = 0; row < MAX_ROWS; row++) begin : g_input
    if (row < TERMS) begin : g_term
      assign rows[0][row] = terms[row];
    end else begin : g_zero
      assign rows[0][row] = '0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(level);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = rows_after(level + 1);

    // Reduce each group of three rows to a sum and a shifted majority
    for (genvar group_index = 0; group_index < GROUPS; group_index++) begin : g_group
      logic [WIDTH-1:0] x;
      logic [WIDTH-1:0] y;
      logic [WIDTH-1:0] z;
      // The top majority bit falls off the shift
      /* verilator lint_off UNUSEDSIGNAL */
      logic [WIDTH-1:0] majority;
      /* verilator lint_on UNUSEDSIGNAL */

      assign x = rows[level][3*group_index];
      assign y = rows[level][3*group_index+1];
      assign z = rows[level][3*group_index+2];
      assign majority = (x & y) | (x & z) | (y & z);
      assign rows[level+1][2*group_index] = x ^ y ^ z;
      assign rows[level+1][2*group_index+1] = {majority[WIDTH-2:0], 1'b0};
    end

    // Pass the leftover rows on, and tie off the unused ones
    for (genvar row = 3 * GROUPS; row < IN_ROWS; row++) begin : g_pass
      assign rows[level+1][row-GROUPS] = rows[level][row];
    end

    for (genvar row = OUT_ROWS; row < MAX_ROWS; row++) begin : g_unused
      assign rows[level+1][row] = '0;
    end
  end

  assign sum   = rows[LEVELS][0];
  assign carry = rows[LEVELS][1];

endmodule
