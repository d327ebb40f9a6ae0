// Crossbar assertions

module sng_xbar_chk
  import sng_pkg::*;
#(
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64,
    parameter int unsigned OUT_DEPTH = 3,
    localparam int unsigned INPUTS = XBAR_PORTS,
    localparam int unsigned SLOTS = (CAP < SHARED + 1) ? CAP : SHARED + 1,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned SHARED_W = $clog2(SHARED + 1),
    localparam int unsigned CNT_W = $clog2(CAP + 1),
    localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned STAMP_W = 32,

    // Cycles a queue head can wait while its bank stays ready: the bank's
    // pointer passes at most every other input, and each input in front can
    // decline the grant once per other bank before it accepts.
    localparam int unsigned WAIT_BOUND = (BANKS - 1) * (INPUTS * (INPUTS + 1) / 2 - 1) + INPUTS + BANKS - 2
) (
    input logic clk,
    input logic rst_n,

    // Ports and scheduler
    input logic [INPUTS-1:0]                in_valid,
    input logic [INPUTS-1:0]                in_ready,
    input logic [INPUTS-1:0][   BANK_W-1:0] in_bank,
    input logic [ BANKS-1:0]                out_valid,
    input logic [ BANKS-1:0]                out_ready,
    input upd_t [ BANKS-1:0]                out_upd,
    input logic [INPUTS-1:0][    BANKS-1:0] request,
    input logic [INPUTS-1:0][    BANKS-1:0] grant,
    input logic [ BANKS-1:0]                avail,
    input logic [ BANKS-1:0][OUT_CNT_W-1:0] credit_used,
    input logic [ BANKS-1:0][OUT_CNT_W-1:0] out_count,

    // Pool
    input logic [  INPUTS-1:0]                             spare_valid,
    input logic [  INPUTS-1:0][     SLOT_W-1:0]            spare,
    input logic [  INPUTS-1:0][      CNT_W-1:0]            held,
    input logic [SHARED_W-1:0]                             shared_used,
    input logic [  INPUTS-1:0][      SLOTS-1:0]            free_map,
    input logic [  INPUTS-1:0][      BANKS-1:0][CNT_W-1:0] voq_count,
    input logic [  INPUTS-1:0]                             alloc,
    input logic [  INPUTS-1:0][     SLOT_W-1:0]            alloc_slot,
    input logic [  INPUTS-1:0]                             release_entry,
    input logic [  INPUTS-1:0][     SLOT_W-1:0]            release_slot,
    input logic [  INPUTS-1:0][     SLOT_W-1:0]            dequeue_head,
    input logic [   BANKS-1:0]                             xfer_valid,
    input logic [   BANKS-1:0][XBAR_PORT_W-1:0]            xfer_input
);

  logic [ INPUTS-1:0]                         take;
  logic [ INPUTS-1:0]                         granted;
  logic [  BANKS-1:0]                         pop;
  logic [ INPUTS-1:0][  SLOTS-1:0]            in_use_q;
  logic [STAMP_W-1:0]                         stamp_q       [INPUTS][SLOTS];
  logic [ BANK_W-1:0]                         stamp_bank_q  [INPUTS][SLOTS];
  logic [ INPUTS-1:0][STAMP_W-1:0]            arrivals_q;
  logic [ INPUTS-1:0][  BANKS-1:0][STAMP_W:0] last_out_q;
  logic [ INPUTS-1:0][  BANKS-1:0][     31:0] wait_q;
  logic [       31:0]                         outstanding_q;
  logic [ INPUTS-1:0]                         double_alloc;
  logic [ INPUTS-1:0]                         stray_release;
  logic [ INPUTS-1:0]                         stray_read;
  logic [ INPUTS-1:0]                         collision;
  logic [ INPUTS-1:0]                         out_of_order;
  logic [ INPUTS-1:0]                         wrong_queue;
  logic [       31:0]                         held_sum;
  logic [       31:0]                         shared_sum;
  logic [       31:0]                         queued_sum;
  logic [ INPUTS-1:0][       31:0]            input_sum;
  logic [ INPUTS-1:0][       31:0]            free_sum;

  assign take = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  // Count free slots and note the inputs read this cycle
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      granted[i]  = |grant[i];
      free_sum[i] = 32'($countones(free_map[i]));
    end
  end

  // Sum the pool's own counters
  always_comb begin
    held_sum   = '0;
    shared_sum = '0;
    queued_sum = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      held_sum += 32'(held[i]);
      if (held[i] > CNT_W'(1)) begin
        shared_sum += 32'(held[i]) - 32'd1;
      end
      input_sum[i] = 32'(spare_valid[i]);
      for (int unsigned b = 0; b < BANKS; b++) begin
        input_sum[i] += 32'(voq_count[i][b]);
        if (xfer_valid[b] && 32'(xfer_input[b]) == i) begin
          input_sum[i] += 32'd1;
        end
      end
    end
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        queued_sum += 32'(voq_count[i][b]);
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      queued_sum += 32'(xfer_valid[b]) + 32'(out_count[b]);
    end
  end

  // Check slot ownership against a shadow map, and that no read meets the
  // write of its own memory, which would return the old word
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      double_alloc[i]  = alloc[i] && (in_use_q[i][alloc_slot[i]] || !free_map[i][alloc_slot[i]]);
      stray_release[i] = release_entry[i] && !in_use_q[i][release_slot[i]];
      stray_read[i]    = granted[i] && !in_use_q[i][dequeue_head[i]];
      collision[i]     = granted[i] && take[i] && dequeue_head[i] == spare[i];
    end
  end

  // Check that every queue leaves in arrival order
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      out_of_order[i] = 1'b0;
      wrong_queue[i]  = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (grant[i][b]) begin
          if (last_out_q[i][b][STAMP_W] && stamp_q[i][dequeue_head[i]] <= last_out_q[i][b][STAMP_W-1:0]) begin
            out_of_order[i] = 1'b1;
          end
          if (stamp_bank_q[i][dequeue_head[i]] != BANK_W'(b)) begin
            wrong_queue[i] = 1'b1;
          end
        end
      end
    end
  end

  // Keep the shadow state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
      arrivals_q <= '0;
      last_out_q <= '0;
      outstanding_q <= '0;
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (alloc[i]) begin
          in_use_q[i][alloc_slot[i]] <= 1'b1;
        end
        if (release_entry[i]) begin
          in_use_q[i][release_slot[i]] <= 1'b0;
        end
        if (take[i]) begin
          stamp_q[i][spare[i]] <= arrivals_q[i];
          stamp_bank_q[i][spare[i]] <= in_bank[i];
          arrivals_q[i] <= arrivals_q[i] + 1'b1;
        end
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (grant[i][b]) begin
            last_out_q[i][b] <= {1'b1, stamp_q[i][dequeue_head[i]]};
          end
        end
      end
      outstanding_q <= outstanding_q + 32'($countones(take)) - 32'($countones(pop));
    end
  end

  // Count how long each queue head has waited for its bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (voq_count[i][b] != '0 && avail[b] && !grant[i][b]) begin
            wait_q[i][b] <= wait_q[i][b] + 1'b1;
          end else begin
            wait_q[i][b] <= '0;
          end
        end
      end
    end
  end

  // Hold off the checks that look back for the first cycle after reset, whose past values can predate a reset of
  // one edge. The flop gates their antecedents, because disable iff reads its current value, already set then.
  logic was_up_q;

  always_ff @(posedge clk) was_up_q <= rst_n;

  // Matching and requests
  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    a_one_output :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[i]));
    a_granted_request :
    assert property (@(posedge clk) disable iff (!rst_n) (grant[i] & ~request[i]) == '0);
    a_fifo_order :
    assert property (@(posedge clk) disable iff (!rst_n) !out_of_order[i]);
    a_right_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !wrong_queue[i]);
    a_input_account :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(held[i]) == input_sum[i]);
    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n) held[i] <= CNT_W'(CAP));
    a_reserved :
    // The spare of each input is refilled in the cycles that follow reset
    assert property (@(posedge clk) disable iff (!rst_n) was_up_q && $past(
        rst_n, 2
    ) && held[i] == '0 |=> spare_valid[i]);
    a_ready_is_spare :
    assert property (@(posedge clk) disable iff (!rst_n) in_ready[i] == spare_valid[i]);
    a_slots_total :
    assert property (@(posedge clk) disable iff (!rst_n) free_sum[i] + 32'(held[i]) == SLOTS);
    a_no_double_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) !double_alloc[i]);
    a_no_stray_release :
    assert property (@(posedge clk) disable iff (!rst_n) !stray_release[i]);
    a_read_held_slot :
    assert property (@(posedge clk) disable iff (!rst_n) !stray_read[i]);
    a_no_read_write_collision :
    assert property (@(posedge clk) disable iff (!rst_n) !collision[i]);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_bounded_wait :
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[i][b] <= WAIT_BOUND);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_output
    logic [INPUTS-1:0] column;
    always_comb begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        column[i] = grant[i][b];
      end
    end

    a_one_input :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(column));
    a_granted_avail :
    assert property (@(posedge clk) disable iff (!rst_n) |column |-> avail[b]);
    a_queue_fits :
    assert property (@(posedge clk) disable iff (!rst_n) out_count[b] + OUT_CNT_W'(xfer_valid[b]) == credit_used[b]);
    a_out_hold :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[b] && !out_ready[b] |=> out_valid[b] && $stable(
        out_upd[b]
    ));
  end

  // Pool accounting
  a_pool_total :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum <= SHARED + INPUTS);
  a_shared_total :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(shared_used) == shared_sum);
  a_shared_limit :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used <= SHARED_W'(SHARED));

  // Nothing lost or duplicated between the ports
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q == queued_sum);

  // Ports are quiet in reset and in the cycle it ends
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> in_ready == '0 && out_valid == '0);

endmodule

bind sng_xbar sng_xbar_chk #(
    .SHARED   (SHARED),
    .CAP      (CAP),
    .OUT_DEPTH(OUT_DEPTH)
) u_xbar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_bank      (in_bank),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_upd      (out_upd),
    .request      (request),
    .grant        (grant),
    .avail        (avail),
    .credit_used  (credit_used_q),
    .out_count    (out_count_q),
    .spare_valid  (u_pool.spare_valid_q),
    .spare        (u_pool.spare_q),
    .held         (u_pool.held_q),
    .shared_used  (u_pool.shared_used_q),
    .free_map     (u_pool.free_q),
    .voq_count    (u_pool.count_q),
    .alloc        (u_pool.alloc),
    .alloc_slot   (u_pool.alloc_slot),
    .release_entry(u_pool.release_entry),
    .release_slot (u_pool.read_slot_q),
    .dequeue_head (u_pool.dequeue_head),
    .xfer_valid   (u_pool.xfer_valid_q),
    .xfer_input   (u_pool.xfer_input_q)
);
