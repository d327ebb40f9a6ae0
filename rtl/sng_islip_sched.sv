// iSLIP scheduler, two iterations

module sng_islip_sched #(
    parameter int unsigned INPUTS = 8,
    parameter int unsigned OUTPUTS = 8,
    localparam int unsigned IN_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned OUT_W = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [INPUTS-1:0][OUTPUTS-1:0] request,
    output logic [INPUTS-1:0][OUTPUTS-1:0] grant
);

  logic [OUTPUTS-1:0][   IN_W-1:0] grant_ptr_q;
  logic [ INPUTS-1:0][  OUT_W-1:0] accept_ptr_q;
  logic [OUTPUTS-1:0][ INPUTS-1:0] column1;
  logic [OUTPUTS-1:0][ INPUTS-1:0] column2;
  logic [OUTPUTS-1:0][ INPUTS-1:0] offer1;
  logic [OUTPUTS-1:0][ INPUTS-1:0] offer2;
  logic [ INPUTS-1:0][OUTPUTS-1:0] offered1;
  logic [ INPUTS-1:0][OUTPUTS-1:0] offered2;
  logic [ INPUTS-1:0][OUTPUTS-1:0] accept1;
  logic [ INPUTS-1:0][OUTPUTS-1:0] accept2;
  logic [ INPUTS-1:0]              input_offered1;
  logic [ INPUTS-1:0]              input_taken1;
  logic [OUTPUTS-1:0]              output_taken1;
  logic [OUTPUTS-1:0][   IN_W-1:0] accepted_input;
  logic [ INPUTS-1:0][  OUT_W-1:0] accepted_output;

  // First grant phase, one encoder per output
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        column1[o][i] = request[i][o];
      end
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_grant1
    sng_ppe #(
        .WIDTH(INPUTS)
    ) u_ppe (
        .request(column1[o]),
        .pointer(grant_ptr_q[o]),
        .grant  (offer1[o])
    );
  end

  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        offered1[i][o] = offer1[o][i];
      end
      input_offered1[i] = |offered1[i];
    end
  end

  // First accept phase, one encoder per input
  for (genvar i = 0; i < INPUTS; i++) begin : g_accept1
    sng_ppe #(
        .WIDTH(OUTPUTS)
    ) u_ppe (
        .request(offered1[i]),
        .pointer(accept_ptr_q[i]),
        .grant  (accept1[i])
    );
  end

  always_comb begin
    input_taken1  = '0;
    output_taken1 = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        input_taken1[i] |= accept1[i][o];
        output_taken1[o] |= accept1[i][o];
      end
    end
  end

  // Second grant phase over inputs that got no first offer. An input with an
  // offer always accepts one, so these are exactly the unmatched inputs, and
  // this phase runs beside the first accept instead of after it.
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        column2[o][i] = request[i][o] && !input_offered1[i];
      end
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_grant2
    sng_ppe #(
        .WIDTH(INPUTS)
    ) u_ppe (
        .request(column2[o]),
        .pointer(grant_ptr_q[o]),
        .grant  (offer2[o])
    );
  end

  // Second accept phase, dropping offers of outputs matched in the first
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        offered2[i][o] = offer2[o][i] && !output_taken1[o];
      end
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_accept2
    sng_ppe #(
        .WIDTH(OUTPUTS)
    ) u_ppe (
        .request(offered2[i]),
        .pointer(accept_ptr_q[i]),
        .grant  (accept2[i])
    );
  end

  assign grant = accept1 | accept2;

  // Encode first-iteration pairs for the pointer update
  always_comb begin
    accepted_input  = '0;
    accepted_output = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        if (accept1[i][o]) begin
          accepted_input[o] |= IN_W'(i);
          accepted_output[i] |= OUT_W'(o);
        end
      end
    end
  end

  // Move pointers one past a first-iteration accept only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_ptr_q  <= '0;
      accept_ptr_q <= '0;
    end else begin
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        if (output_taken1[o]) begin
          grant_ptr_q[o] <= (accepted_input[o] == IN_W'(INPUTS - 1)) ? '0 : accepted_input[o] + 1'b1;
        end
      end

      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (input_taken1[i]) begin
          accept_ptr_q[i] <= (accepted_output[i] == OUT_W'(OUTPUTS - 1)) ? '0 : accepted_output[i] + 1'b1;
        end
      end
    end
  end

endmodule
