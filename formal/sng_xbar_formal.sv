// Scheduler proof harness

module sng_xbar_formal #(
    parameter int unsigned INPUTS = 4,
    parameter int unsigned OUTPUTS = 4,
    parameter int unsigned WAIT_BOUND = 27,
    parameter bit CHECK_WAIT = 1'b0,
    localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2),
    localparam int unsigned IN_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned OUT_W = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [INPUTS-1:0][OUTPUTS-1:0] request
);

  logic [INPUTS-1:0][OUTPUTS-1:0] grant;
  logic [INPUTS-1:0][OUTPUTS-1:0] held_q;
  logic [WAIT_W-1:0]              wait_q;
  logic                           watched_request;
  logic                           watched_grant;

  // Follow one queue, chosen freely by the solver
  (* anyconst *)logic [  IN_W-1:0]              watch_input;
  (* anyconst *)logic [ OUT_W-1:0]              watch_output;
  logic                           started_q = 1'b0;

  sng_islip_sched #(
      .INPUTS (INPUTS),
      .OUTPUTS(OUTPUTS)
  ) u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .grant  (grant)
  );

  assign watched_request = request[watch_input][watch_output];
  assign watched_grant   = grant[watch_input][watch_output];

  // Start in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Track requests left waiting and how long the watched one has waited
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      wait_q <= '0;
    end else begin
      held_q <= request & ~grant;
      if (watched_request && !watched_grant) begin
        if (wait_q <= WAIT_W'(WAIT_BOUND)) begin
          wait_q <= wait_q + 1'b1;
        end
      end else begin
        wait_q <= '0;
      end
    end
  end

  // Hold a waiting request until it is granted, as a queue head does
  always_comb begin
    if (CHECK_WAIT && started_q && rst_n) begin
      assume ((request & held_q) == held_q);
    end
  end

  // Check the matching and the wait bound
  always_comb begin
    if (started_q && rst_n) begin
      assert ((grant & ~request) == '0);
      for (int unsigned i = 0; i < INPUTS; i++) begin
        assert (at_most_one_out(grant[i]));
      end
      for (int unsigned o = 0; o < OUTPUTS; o++) begin
        assert (at_most_one_in(column(grant, o)));
      end
      if (CHECK_WAIT) begin
        assume (32'(watch_input) < INPUTS && 32'(watch_output) < OUTPUTS);
        assert (wait_q <= WAIT_W'(WAIT_BOUND));
      end
    end
  end

  function automatic logic at_most_one_out(input logic [OUTPUTS-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic at_most_one_in(input logic [INPUTS-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic [INPUTS-1:0] column(input logic [INPUTS-1:0][OUTPUTS-1:0] matrix,
                                               input int unsigned o);
    for (int unsigned i = 0; i < INPUTS; i++) begin
      column[i] = matrix[i][o];
    end
  endfunction

endmodule
