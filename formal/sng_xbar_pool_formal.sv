// Side-buffer proof harness

module sng_xbar_pool_formal #(
    parameter int unsigned INPUTS = 2,
    parameter int unsigned BANKS = 2,
    parameter int unsigned SHARED = 2,
    parameter int unsigned CAP = 2,
    parameter int unsigned DATA_W = 2,
    localparam int unsigned IN_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned SLOTS = (CAP < SHARED + 1) ? CAP : SHARED + 1,
    localparam int unsigned AHEAD_W = $clog2(SHARED + INPUTS + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [INPUTS-1:0]             in_valid,
    input logic [INPUTS-1:0][BANK_W-1:0] in_bank,
    input logic [INPUTS-1:0][DATA_W-1:0] in_data,
    input logic [INPUTS-1:0][ BANKS-1:0] grant,
    input logic                          pick
);

  logic [ INPUTS-1:0]             in_ready;
  logic [ INPUTS-1:0][ BANKS-1:0] voq_nonempty;
  logic [  BANKS-1:0]             xfer_valid;
  logic [  BANKS-1:0][DATA_W-1:0] xfer_data;
  logic                           started_q = 1'b0;

  // Follow one update of one queue, chosen freely by the solver. The choice
  // is the free initial value of a register that never changes, because an
  // anyconst wire was seen to change between steps in this harness.
  logic [   IN_W-1:0]             watch_input;
  logic [ BANK_W-1:0]             watch_bank;
  logic                           armed_q;
  logic                           check_q;
  logic [AHEAD_W-1:0]             queued_q;
  logic [AHEAD_W-1:0]             ahead_q;
  logic [ DATA_W-1:0]             watched_q;
  logic                           arrive;
  logic                           leave;

  sng_xbar_pool #(
      .INPUTS(INPUTS),
      .BANKS (BANKS),
      .SHARED(SHARED),
      .CAP   (CAP),
      .DATA_W(DATA_W)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_bank     (in_bank),
      .in_data     (in_data),
      .voq_nonempty(voq_nonempty),
      .grant       (grant),
      .xfer_valid  (xfer_valid),
      .xfer_data   (xfer_data)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    watch_input <= watch_input;
    watch_bank  <= watch_bank;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Grant any matching over queues that hold updates
  always_comb begin
    if (started_q && rst_n) begin
      assume ((grant & ~voq_nonempty) == '0);
      for (int unsigned i = 0; i < INPUTS; i++) begin
        assume (at_most_one_bank(grant[i]));
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        assume (at_most_one_input(column(grant, b)));
      end
    end
  end

  assign arrive = in_valid[watch_input] && in_ready[watch_input] && in_bank[watch_input] == watch_bank;
  assign leave = grant[watch_input][watch_bank];

  // Count the watched queue and the updates ahead of the watched one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      check_q  <= 1'b0;
      queued_q <= '0;
      ahead_q  <= '0;
    end else begin
      queued_q <= queued_q + AHEAD_W'(arrive) - AHEAD_W'(leave);
      check_q  <= armed_q && leave && ahead_q == '0;
      if (armed_q && leave) begin
        if (ahead_q == '0) begin
          armed_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!armed_q && !check_q && arrive && pick) begin
        armed_q   <= 1'b1;
        ahead_q   <= queued_q - AHEAD_W'(leave);
        watched_q <= in_data[watch_input];
      end
    end
  end

  // Check that the watched update reaches its bank intact
  always_comb begin
    if (started_q && rst_n) begin
      assume (32'(watch_input) < INPUTS && 32'(watch_bank) < BANKS);
      assert (voq_nonempty[watch_input][watch_bank] == (queued_q != '0));
      if (armed_q) begin
        assert (ahead_q < queued_q);
      end
      if (check_q) begin
        assert (xfer_valid[watch_bank]);
        assert (xfer_data[watch_bank] == watched_q);
      end
    end
  end

  // Check that every slot is either free or held, and every held slot is
  // the spare, queued or being read
  always_comb begin
    if (started_q && rst_n) begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        logic [31:0] queued;
        queued = 32'(u_pool.spare_valid_q[i]) + 32'(u_pool.read_valid_q[i]);
        for (int unsigned b = 0; b < BANKS; b++) begin
          queued += 32'(u_pool.count_q[i][b]);
        end
        assert (32'($countones(u_pool.free_q[i])) + 32'(u_pool.held_q[i]) == SLOTS);
        assert (32'(u_pool.held_q[i]) == queued);
      end
    end
  end

  function automatic logic at_most_one_bank(input logic [BANKS-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic at_most_one_input(input logic [INPUTS-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic [INPUTS-1:0] column(input logic [INPUTS-1:0][BANKS-1:0] matrix,
                                               input int unsigned b);
    for (int unsigned i = 0; i < INPUTS; i++) begin
      column[i] = matrix[i][b];
    end
  endfunction

endmodule
