// Crossbar pool cover points

module sng_xbar_pool_cov #(
    parameter int unsigned INPUTS = 8,
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64,
    parameter int unsigned SHARED_W = 8,
    parameter int unsigned CNT_W = 7
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [  INPUTS-1:0]            need,
    input logic [  INPUTS-1:0]            take,
    input logic [  INPUTS-1:0]            shared_request,
    input logic [  INPUTS-1:0]            alloc,
    input logic [  INPUTS-1:0][CNT_W-1:0] held,
    input logic [SHARED_W-1:0]            shared_used
);

  logic [INPUTS-1:0] at_cap;
  logic [INPUTS-1:0] on_reserved;

  // Inputs that want an entry but already hold their cap, and inputs that take an update into their
  // reserved entry, the only one they hold
  always_comb begin
    for (int unsigned index = 0; index < INPUTS; index++) begin
      at_cap[index] = need[index] && held[index] == CNT_W'(CAP);
      on_reserved[index] = take[index] && held[index] == CNT_W'(1);
    end
  end

  // Every shared entry in use
  c_shared_limit :
  cover property (@(posedge clk) disable iff (!rst_n) shared_used == SHARED_W'(SHARED));

  // A shared request refused for want of room
  c_shared_refused :
  cover property (@(posedge clk) disable iff (!rst_n) |(shared_request & ~alloc));

  // An input stopped at its cap
  c_input_cap :
  cover property (@(posedge clk) disable iff (!rst_n) |at_cap);

  // An input moving on its reserved entry alone while the shared part is full
  c_reserved_entry :
  cover property (@(posedge clk) disable iff (!rst_n) |on_reserved && shared_used == SHARED_W'(SHARED));

endmodule

bind sng_xbar_pool sng_xbar_pool_cov #(
    .INPUTS  (INPUTS),
    .SHARED  (SHARED),
    .CAP     (CAP),
    .SHARED_W(SHARED_W),
    .CNT_W   (CNT_W)
) u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .need          (need),
    .take          (take),
    .shared_request(shared_request),
    .alloc         (alloc),
    .held          (held_q),
    .shared_used   (shared_used_q)
);
