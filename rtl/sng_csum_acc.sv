// Ones' complement checksum accumulator

module sng_csum_acc
  import sng_pkg::*;
#(
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned WORDS = AXIS_W / 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid,
    input  logic              first,
    input  logic [AXIS_W-1:0] data,
    input  logic [ WORDS-1:0] word_en,
    input  logic [      16:0] extra,
    output logic              sum_ok
);

  logic [WIDTH-1:0] acc_q;
  logic [WIDTH-1:0] beat_sum;
  logic [     15:0] fold_high;
  logic [     16:0] fold_once;
  logic [     15:0] fold_twice;

  // Add the selected big-endian words of the beat
  always_comb begin
    beat_sum = WIDTH'(extra);
    for (int unsigned w = 0; w < WORDS; w++) begin
      if (word_en[w]) begin
        beat_sum = beat_sum + WIDTH'({data[16*w+:8], data[16*w+8+:8]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (valid) begin
      acc_q <= (first ? '0 : acc_q) + beat_sum;
    end
  end

  // Fold the carries back in twice and compare with all ones
  assign fold_high = 16'(acc_q >> 16);
  assign fold_once = 17'(acc_q[15:0]) + 17'(fold_high);
  assign fold_twice = fold_once[15:0] + 16'(fold_once[16]);
  assign sum_ok = fold_twice == 16'hffff;

endmodule
