// FIFO testbench harness

module sng_fifo_harness (
    input logic clk,
    input logic rst_n,

    input  logic [4:0]       push,
    input  logic [4:0][15:0] push_data,
    output logic [4:0]       full,
    output logic [4:0]       out_valid,
    output logic [4:0][15:0] out_data,
    input  logic [4:0]       out_ready,
    output logic [4:0][ 3:0] count
);

  // RAM-backed, as a power of two and not
  sng_fifo #(
      .WIDTH     (16),
      .DEPTH     (8),
      .RAM_BACKED(1'b1)
  ) u_ram_even (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push[0]),
      .push_data(push_data[0]),
      .full     (full[0]),
      .out_valid(out_valid[0]),
      .out_data (out_data[0]),
      .out_ready(out_ready[0]),
      .count    (count[0])
  );

  sng_fifo #(
      .WIDTH     (16),
      .DEPTH     (6),
      .RAM_BACKED(1'b1)
  ) u_ram_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push[1]),
      .push_data(push_data[1]),
      .full     (full[1]),
      .out_valid(out_valid[1]),
      .out_data (out_data[1]),
      .out_ready(out_ready[1]),
      .count    (count[1])
  );

  // Flop-backed
  sng_fifo #(
      .WIDTH     (16),
      .DEPTH     (7),
      .RAM_BACKED(1'b0)
  ) u_flops_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push[2]),
      .push_data(push_data[2]),
      .full     (full[2]),
      .out_valid(out_valid[2]),
      .out_data (out_data[2]),
      .out_ready(out_ready[2]),
      .count    (count[2])
  );

  sng_fifo #(
      .WIDTH     (16),
      .DEPTH     (8),
      .RAM_BACKED(1'b0)
  ) u_flops_even (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push[3]),
      .push_data(push_data[3]),
      .full     (full[3]),
      .out_valid(out_valid[3]),
      .out_data (out_data[3]),
      .out_ready(out_ready[3]),
      .count    (count[3])
  );

  // RAM-backed, capped at its RAM depth
  sng_fifo #(
      .WIDTH     (16),
      .DEPTH     (8),
      .RAM_BACKED(1'b1),
      .CAPACITY  (8)
  ) u_ram_capped (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push[4]),
      .push_data(push_data[4]),
      .full     (full[4]),
      .out_valid(out_valid[4]),
      .out_data (out_data[4]),
      .out_ready(out_ready[4]),
      .count    (count[4])
  );

endmodule
