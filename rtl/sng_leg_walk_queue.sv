// Walk request queue of leg state

module sng_leg_walk_queue
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              push,
    input  walk_slot_t                        push_slot,
           sng_stream_if.src                  walk_out,
    output logic             [WALK_CNT_W-1:0] count,
    output logic                              release_valid,
    output logic             [    SPEC_W-1:0] release_index,
    output logic             [    EPOCHS-1:0] busy
);

  walk_slot_t                  queue_q [WALK_DEPTH];
  logic       [WALK_PTR_W-1:0] rd_q;
  logic       [WALK_PTR_W-1:0] wr_q;
  logic       [WALK_CNT_W-1:0] count_q;
  logic                        pop;
  walk_slot_t                  head;

  assign count          = count_q;

  // Hand the oldest request to the engine
  assign head           = queue_q[rd_q];
  assign walk_out.valid = count_q != '0;
  assign walk_out.data  = head.walk;
  assign pop            = walk_out.valid && walk_out.ready;

  // Free the killed entry once the engine holds its undo walk
  assign release_valid  = pop && head.release_entry;
  assign release_index  = head.entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + WALK_CNT_W'(push) - WALK_CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[wr_q] <= push_slot;
    end
  end

  // Report the epochs of queued requests
  always_comb begin
    busy = '0;
    for (int unsigned i = 0; i < WALK_DEPTH; i++) begin
      if (WALK_CNT_W'(i) < count_q) begin
        busy[queue_q[WALK_PTR_W'(rd_q+WALK_PTR_W'(i))].walk.order.epoch] = 1'b1;
      end
    end
  end

endmodule
