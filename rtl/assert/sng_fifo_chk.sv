// FIFO checks

module sng_fifo_chk #(
    parameter  int unsigned WIDTH      = 64,
    parameter  int unsigned DEPTH      = 4,
    parameter  bit          RAM_BACKED = 1'b0,
    parameter  int unsigned CAPACITY   = DEPTH,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 3)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               full,
    input logic               out_valid,
    input logic [  WIDTH-1:0] out_data,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] stored
);

  localparam int unsigned FULL_AT_LEAST = (CAPACITY < DEPTH) ? CAPACITY : DEPTH;

  logic pop;

  assign pop = out_valid && out_ready;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No push into a full FIFO
  a_no_overflow :
  assert property (push |-> !full);

  // Count follows the handshakes and stays in range
  a_count_step :
  assert property (##1 count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));
  a_count_bound :
  assert property (count <= COUNT_W'(CAPACITY));
  a_full_at_capacity :
  assert property (count == COUNT_W'(CAPACITY) |-> full);
  a_count_stored :
  assert property (count == stored);

  // Output shows only what is held, so a pop never underflows
  a_valid_held :
  assert property (out_valid |-> count != '0);
  a_full_held :
  assert property (full |-> count >= COUNT_W'(FULL_AT_LEAST));

  // A RAM read in flight can leave the output empty for one cycle, flops never do
  if (RAM_BACKED) begin : g_ram
    a_bubble_short :
    assert property ((count != '0) && !out_valid |=> out_valid);
  end else begin : g_flops
    a_valid_when_held :
    assert property (out_valid == (count != '0));
  end

  // Head holds until taken
  a_head_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // A push into an empty FIFO shows at the output next cycle
  a_empty_latency :
  assert property ((count == '0) && push |=> out_valid);

  a_known :
  assert property (!$isunknown({out_valid, full, count}));

  a_push_known :
  assert property (push |-> !$isunknown(push_data));

endmodule

bind sng_fifo sng_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .RAM_BACKED(RAM_BACKED),
    .CAPACITY  (CAPACITY)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_ready(out_ready),
    .count    (count),
    .stored   (stored)
);
