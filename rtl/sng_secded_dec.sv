// SECDED decoder

module sng_secded_dec
  import sng_pkg::*;
#(
    parameter  int unsigned DATA_W  = 44,
    localparam int unsigned CHECK_W = ecc_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code_fixed,
    output logic              corrected,
    output logic              uncorrectable
);

  // Code position of each data bit, and the data bits that feed each check bit
  logic [ DATA_W-1:0][CHECK_W-1:0] positions;
  logic [CHECK_W-1:0][ DATA_W-1:0] masks;

  // Place data bit i at the i-th code position that is not a power of two, as the encoder does
  for (genvar i = 0; i < DATA_W; i++) begin : g_position
    localparam int unsigned POSITION = i + 1 + $clog2(i + 2 + $clog2(i + 2));

    assign positions[i] = CHECK_W'(POSITION);

    for (genvar j = 0; j < CHECK_W; j++) begin : g_mask
      assign masks[j][i] = POSITION[j];
    end
  end

  localparam int unsigned LAST_POSITION = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data_raw;
  logic [CHECK_W-1:0] check_raw;
  logic [CHECK_W-1:0] syndrome;
  logic               parity_error;
  logic [ DATA_W-1:0] data_flip;
  logic [CHECK_W-1:0] check_flip;
  logic               syndrome_valid;

  assign data_raw  = code[DATA_W-1:0];
  assign check_raw = code[DATA_W+:CHECK_W];

  // Compute the syndrome and the overall parity
  for (genvar j = 0; j < CHECK_W; j++) begin : g_syndrome
    assign syndrome[j] = check_raw[j] ^ (^(data_raw & masks[j]));
  end

  assign parity_error = ^code;

  // Locate a single flipped bit
  for (genvar i = 0; i < DATA_W; i++) begin : g_data_flip
    assign data_flip[i] = parity_error && (syndrome == positions[i]);
  end

  for (genvar j = 0; j < CHECK_W; j++) begin : g_check_flip
    assign check_flip[j] = parity_error && (syndrome == CHECK_W'(1 << j));
  end

  // A syndrome past the last code position cannot come from one flipped bit
  assign syndrome_valid = 32'(syndrome) <= LAST_POSITION;

  assign corrected = parity_error && syndrome_valid;
  assign uncorrectable = (!parity_error && (syndrome != '0)) || (parity_error && !syndrome_valid);

  assign data = data_raw ^ data_flip;
  assign code_fixed = {code[CODE_W-1] ^ (parity_error && (syndrome == '0)), check_raw ^ check_flip, data};

endmodule
