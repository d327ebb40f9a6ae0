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
  function automatic logic [CHECK_W-1:0][DATA_W-1:0] check_masks();
    logic [CHECK_W-1:0][DATA_W-1:0] masks;
    int unsigned position;
    masks = '0;
    position = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned j = 0; j < CHECK_W; j++) begin
        masks[j][i] = position[j];
      end
      position++;
    end
    return masks;
  endfunction

  localparam logic [CHECK_W-1:0][DATA_W-1:0] MASKS = check_masks();

  logic [CHECK_W-1:0] check;

  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    assign check[j] = ^(data & MASKS[j]);
  end

  assign code = {^{data, check}, check, data};

endmodule
