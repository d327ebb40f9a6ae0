// Fan-out engine checks

module sng_fanout_chk
  import sng_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
    input logic             walk_valid,
    input logic             walk_ready,
    input walk_t            walk,
    input logic  [1:0]      upd_valid,
    input logic  [1:0]      upd_ready,
    input upd_t             upd0,
    input upd_t             upd1,
    input logic             host_req_valid,
    input logic             host_req_ready,
    input logic             host_rsp_valid,
    input logic             take,
    input walk_t            next_walk,
    input logic             active,
    input logic  [3:0]      queue_count,
    input logic  [1:0][3:0] port_queued
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned PORT_DEPTH = 8;
  localparam int unsigned ORDER_DEPTH = 16;

  // Shadow queue of accepted walks, to check they start in arrival order
  walk_t                           order_q    [ORDER_DEPTH];
  logic  [$clog2(ORDER_DEPTH)-1:0] order_rd_q;
  logic  [$clog2(ORDER_DEPTH)-1:0] order_wr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_rd_q <= '0;
      order_wr_q <= '0;
    end else begin
      if (walk_valid && walk_ready) begin
        order_q[order_wr_q] <= walk;
        order_wr_q          <= order_wr_q + 1'b1;
      end
      if (take) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  // Handshakes
  a_no_walk_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid && walk_ready |-> init_done);

  a_upd0_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_valid[0] && !upd_ready[0] |=> upd_valid[0] && $stable(
      upd0
  ));

  a_upd1_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_valid[1] && !upd_ready[1] |=> upd_valid[1] && $stable(
      upd1
  ));

  a_host_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_valid && host_req_ready |-> ##2 host_rsp_valid);

  // Queues never overflow
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH);

  a_port0_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(port_queued[0]) <= PORT_DEPTH);

  a_port1_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(port_queued[1]) <= PORT_DEPTH);

  // Walks start in the order they were accepted, so an undo follows every walk of its leg queued before it
  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> next_walk == ((order_rd_q == order_wr_q) ? walk : order_q[order_rd_q]));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) take && active);

endmodule

bind sng_fanout sng_fanout_chk u_sng_fanout_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .walk_valid    (walk_in.valid),
    .walk_ready    (walk_in.ready),
    .walk          (walk_in.data),
    .upd_valid     ({upd_out[1].valid, upd_out[0].valid}),
    .upd_ready     ({upd_out[1].ready, upd_out[0].ready}),
    .upd0          (upd_out[0].data),
    .upd1          (upd_out[1].data),
    .host_req_valid(host.req_valid),
    .host_req_ready(host.req_ready),
    .host_rsp_valid(host.rsp_valid),
    .take          (take),
    .next_walk     (next_walk),
    .active        (active_q),
    .queue_count   (queue_count_q),
    .port_queued   (port_queued)
);
