// SECDED encoder

module sng_secded_enc
  import sng_pkg::*;
#(
    parameter  int unsigned DATA_W  = 44,
    localparam int unsigned CHECK_W = ecc_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // Data bits that feed each check bit
  logic [CHECK_W-1:0][DATA_W-1:0] masks;

  // Place data bit i at the i-th code position that is not a power of two. The closed form stands in for a search
  // loop in a constant function, whose lines the line coverage counts as never run.
  for (genvar i = 0; i < DATA_W; i++) begin : g_position
    localparam int unsigned POSITION = i + 1 + $clog2(i + 2 + $clog2(i + 2));

    for (genvar j = 0; j < CHECK_W; j++) begin : g_mask
      assign masks[j][i] = POSITION[j];
    end
  end

  logic [CHECK_W-1:0] check;

  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    assign check[j] = ^(data & masks[j]);
  end

  assign code = {^{data, check}, check, data};

endmodule
