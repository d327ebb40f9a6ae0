// SECDED decoder checks

module sng_secded_chk
  import sng_pkg::*;
#(
    parameter  int unsigned DATA_W  = 44,
    localparam int unsigned CHECK_W = ecc_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W + 1
) (
    input logic [CODE_W-1:0] code,
    input logic [DATA_W-1:0] data,
    input logic [CODE_W-1:0] code_fixed,
    input logic              corrected,
    input logic              uncorrectable
);

  logic [CODE_W-1:0] stored_encoded;
  logic [CODE_W-1:0] fixed_encoded;
  logic              known;
  logic              odd;

  // Re-encode the stored and the corrected data
  sng_secded_enc #(
      .DATA_W(DATA_W)
  ) u_stored (
      .data(code[DATA_W-1:0]),
      .code(stored_encoded)
  );

  sng_secded_enc #(
      .DATA_W(DATA_W)
  ) u_fixed (
      .data(data),
      .code(fixed_encoded)
  );

  assign known = !$isunknown(code);
  assign odd   = ^code;

  // The decoder has no clock, so the checks sample on every change of the stored word. A sampled value is the
  // settled one from before the change, which avoids the glitches of the decoder's own update.
  default clocking @(code);
  endclocking

  // Flags
  a_flags_exclusive :
  assert property (known |-> !(corrected && uncorrectable));
  a_flags_known :
  assert property (known |-> !$isunknown({data, code_fixed, corrected, uncorrectable}));

  // A code word reads clean and passes unchanged
  a_codeword_clean :
  assert property (known && (code == stored_encoded) |-> !corrected && !uncorrectable);
  a_clean_unchanged :
  assert property (known && !corrected && !uncorrectable |-> code_fixed == code && code == stored_encoded);

  // Odd parity is always flagged, and even parity is never corrected
  a_odd_flagged :
  assert property (known && odd |-> corrected || uncorrectable);
  a_even_not_corrected :
  assert property (known && !odd |-> !corrected);

  // A correction flips one bit and gives a code word
  a_fixed_data :
  assert property (known |-> code_fixed[DATA_W-1:0] == data);
  a_fixed_codeword :
  assert property (known && corrected |-> code_fixed == fixed_encoded);
  a_fixed_one_bit :
  assert property (known && corrected |-> $onehot(code ^ code_fixed));

  // Outcomes
  c_corrected_data :
  cover property (corrected && (code[DATA_W-1:0] != data));
  c_corrected_check :
  cover property (corrected && (code[DATA_W-1:0] == data) && (code[CODE_W-1] == code_fixed[CODE_W-1]));
  c_corrected_parity :
  cover property (corrected && (code[CODE_W-2:0] == code_fixed[CODE_W-2:0]));
  c_uncorrectable_even :
  cover property (uncorrectable && !odd);
  c_uncorrectable_odd :
  cover property (uncorrectable && odd);

endmodule
