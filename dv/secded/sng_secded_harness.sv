// SECDED testbench harness

module sng_secded_harness
  import sng_pkg::*;
#(
    localparam int unsigned WIDTHS     = 7,
    localparam int unsigned MAX_DATA_W = 166,
    localparam int unsigned MAX_CODE_W = 175
) (
    input  logic [WIDTHS-1:0][MAX_DATA_W-1:0] data,
    output logic [WIDTHS-1:0][MAX_CODE_W-1:0] code,
    input  logic [WIDTHS-1:0][MAX_CODE_W-1:0] received,
    output logic [WIDTHS-1:0][MAX_DATA_W-1:0] data_out,
    output logic [WIDTHS-1:0][MAX_CODE_W-1:0] code_fixed,
    output logic [WIDTHS-1:0]                 corrected,
    output logic [WIDTHS-1:0]                 uncorrectable
);

  localparam int unsigned DATA_WIDTHS[WIDTHS] = '{
      LIST_ENTRY_W,
      SCRUB_ENTRY_W,
      SYM_SLOT_W,
      SCRUB_BASKET_W,
      LEG_CFG_DATA_W,
      LEG_STATE_DATA_W,
      LEG_BASIS_W
  };

  // One encoder and one decoder at each protected width
  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned DATA_W = DATA_WIDTHS[w];
    localparam int unsigned CODE_W = ecc_code_w(DATA_W);

    logic [CODE_W-1:0] encoded;
    logic [DATA_W-1:0] decoded;
    logic [CODE_W-1:0] fixed;

    sng_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(data[w][DATA_W-1:0]),
        .code(encoded)
    );

    sng_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code         (received[w][CODE_W-1:0]),
        .data         (decoded),
        .code_fixed   (fixed),
        .corrected    (corrected[w]),
        .uncorrectable(uncorrectable[w])
    );

    assign code[w]       = MAX_CODE_W'(encoded);
    assign data_out[w]   = MAX_DATA_W'(decoded);
    assign code_fixed[w] = MAX_CODE_W'(fixed);
  end

endmodule
