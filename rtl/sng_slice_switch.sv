// Slice switch with host indirection table

module sng_slice_switch
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice lookup for every lane head
    input  logic [LANES-1:0][SLICE_HASH_W-1:0] head_hash,
    output logic [LANES-1:0][     SLICE_W-1:0] head_slice,

    // Records from the venue pipes
    input  logic       [VENUES-1:0]              in_valid,
    output logic       [VENUES-1:0]              in_ready,
    input  slice_rec_t [VENUES-1:0]              in_rec,
    input  logic       [VENUES-1:0][SLICE_W-1:0] in_slice,

    // Slice queues
    output logic       [SLICES-1:0] out_valid,
    input  logic       [SLICES-1:0] out_ready,
    output slice_rec_t [SLICES-1:0] out_rec,

    // Indirection table access
    input  logic                    table_write,
    input  logic [SLICE_HASH_W-1:0] table_index,
    input  logic [     SLICE_W-1:0] table_data,
    output logic [     SLICE_W-1:0] table_read,

    output logic [EPOCHS-1:0] busy
);

  localparam int unsigned QUEUE_W = $clog2(SLICE_QUEUE_DEPTH);
  localparam int unsigned COUNT_W = QUEUE_W + 1;

  logic       [INDIRECT_ENTRIES-1:0][          SLICE_W-1:0] indirect_q;
  slice_rec_t [          SLICES-1:0][SLICE_QUEUE_DEPTH-1:0] queue_q;
  logic       [          SLICES-1:0][SLICE_QUEUE_DEPTH-1:0] full_q;
  logic       [          SLICES-1:0][          QUEUE_W-1:0] rd_q;
  logic       [          SLICES-1:0][          QUEUE_W-1:0] wr_q;
  logic       [          SLICES-1:0][          COUNT_W-1:0] count_q;
  logic                                                     first_q;
  logic                                                     second;
  logic       [          SLICES-1:0][          COUNT_W-1:0] room;

  // Look up every head, so the pipes register the slice with the record
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      head_slice[l] = indirect_q[head_hash[l]];
    end
  end

  assign table_read = indirect_q[table_index];

  // Reset mapping: entry i selects slice i mod 4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < INDIRECT_ENTRIES; i++) begin
        indirect_q[i] <= SLICE_W'(i);
      end
    end else if (table_write) begin
      indirect_q[table_index] <= table_data;
    end
  end

  // Admit both venues into the queues, first_q picks who goes first this cycle
  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      room[s] = COUNT_W'(SLICE_QUEUE_DEPTH) - count_q[s];
    end
    second = !first_q;
    in_ready = '0;
    in_ready[first_q] = room[in_slice[first_q]] != '0;
    if (in_valid[first_q] && in_ready[first_q] && in_slice[first_q] == in_slice[second]) begin
      in_ready[second] = room[in_slice[second]] > COUNT_W'(1);
    end else begin
      in_ready[second] = room[in_slice[second]] != '0;
    end
  end

  always_ff @(posedge clk) begin
    logic        [QUEUE_W-1:0] wr;
    logic        [COUNT_W-1:0] count;
    int unsigned               v;

    if (!rst_n) begin
      full_q <= '0;
      rd_q <= '0;
      wr_q <= '0;
      count_q <= '0;
      first_q <= 1'b0;
    end else begin
      first_q <= !first_q;
      for (int s = 0; s < SLICES; s++) begin
        wr = wr_q[s];
        count = count_q[s];

        // Pop the head
        if (out_valid[s] && out_ready[s]) begin
          full_q[s][rd_q[s]] <= 1'b0;
          rd_q[s] <= rd_q[s] + 1'b1;
          count = count - 1'b1;
        end

        // Push in admission order
        for (int k = 0; k < VENUES; k++) begin
          v = (k == 0) ? 32'(first_q) : 32'(second);
          if (in_valid[v] && in_ready[v] && in_slice[v] == SLICE_W'(s)) begin
            full_q[s][wr] <= 1'b1;
            wr = wr + 1'b1;
            count = count + 1'b1;
          end
        end
        wr_q[s] <= wr;
        count_q[s] <= count;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic        [QUEUE_W-1:0] wr;
    int unsigned               v;

    for (int s = 0; s < SLICES; s++) begin
      wr = wr_q[s];
      for (int k = 0; k < VENUES; k++) begin
        v = (k == 0) ? 32'(first_q) : 32'(second);
        if (in_valid[v] && in_ready[v] && in_slice[v] == SLICE_W'(s)) begin
          queue_q[s][wr] <= in_rec[v];
          wr = wr + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      out_valid[s] = count_q[s] != '0;
      out_rec[s]   = queue_q[s][rd_q[s]];
    end
  end

  // Report the epochs of queued records
  always_comb begin
    busy = '0;
    for (int s = 0; s < SLICES; s++) begin
      for (int i = 0; i < SLICE_QUEUE_DEPTH; i++) begin
        for (int e = 0; e < EPOCHS; e++) begin
          if (full_q[s][i] && queue_q[s][i].order.epoch == EPOCH_W'(e)) begin
            busy[e] = 1'b1;
          end
        end
      end
    end
  end

endmodule
