// SECDED proof harness

module sng_secded_formal
  import sng_pkg::*;
#(
    parameter  int unsigned DATA_W  = 44,
    localparam int unsigned CHECK_W = ecc_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W + 1
) (
    input logic [DATA_W-1:0] data,
    input logic [       7:0] first,
    input logic [       7:0] second
);

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] reference;
  logic [CODE_W-1:0] first_mask;
  logic [CODE_W-1:0] second_mask;

  logic [2:0][CODE_W-1:0] received;
  logic [2:0][DATA_W-1:0] data_out;
  logic [2:0][CODE_W-1:0] code_fixed;
  logic [2:0]             corrected;
  logic [2:0]             uncorrectable;

  // Encode, then read back clean, with one flip and with two
  sng_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  assign first_mask  = CODE_W'(1) << first;
  assign second_mask = CODE_W'(1) << second;
  assign received[0] = code;
  assign received[1] = code ^ first_mask;
  assign received[2] = code ^ first_mask ^ second_mask;

  for (genvar flips = 0; flips < 3; flips++) begin : g_read
    sng_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code         (received[flips]),
        .data         (data_out[flips]),
        .code_fixed   (code_fixed[flips]),
        .corrected    (corrected[flips]),
        .uncorrectable(uncorrectable[flips])
    );
  end

  // Build the reference code word from the code positions
  always_comb begin
    int unsigned position;
    int unsigned index;
    logic [CHECK_W-1:0] check;
    check = '0;
    index = 0;
    for (position = 1; position <= DATA_W + CHECK_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          check ^= CHECK_W'(position);
        end
        index++;
      end
    end
    reference = {^{check, data}, check, data};
  end

  // Choose two distinct bits of the code word
  always_comb begin
    assume (32'(first) < CODE_W);
    assume (32'(second) < CODE_W);
    assume (first != second);
  end

  // Check the encoder against the specification
  always_comb begin
    assert (code == reference);
  end

  // Clean word
  always_comb begin
    assert (data_out[0] == data);
    assert (code_fixed[0] == code);
    assert (!corrected[0]);
    assert (!uncorrectable[0]);
  end

  // One flipped bit is corrected
  always_comb begin
    assert (data_out[1] == data);
    assert (code_fixed[1] == code);
    assert (corrected[1]);
    assert (!uncorrectable[1]);
  end

  // Two flipped bits are flagged and never corrected
  always_comb begin
    assert (uncorrectable[2]);
    assert (!corrected[2]);
  end

  // Reach a flip in each field of the word
  always_comb begin
    cover (32'(first) < DATA_W && corrected[1]);
    cover (32'(first) >= DATA_W && 32'(first) < DATA_W + CHECK_W && corrected[1]);
    cover (32'(first) == CODE_W - 1 && corrected[1]);
    cover (32'(first) < DATA_W && 32'(second) >= DATA_W && uncorrectable[2]);
  end

endmodule
