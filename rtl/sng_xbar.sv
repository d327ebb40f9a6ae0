// Update crossbar, fan-out engines to accumulator banks

module sng_xbar
  import sng_pkg::*;
#(
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64
) (
    input logic             clk,
    input logic             rst_n,
          sng_stream_if.dst upd_in [XBAR_PORTS],
          sng_stream_if.src upd_out[     BANKS],
          sng_drain_if.unit drain
);

  localparam int unsigned UPD_W = $bits(upd_t);

  // A grant holds its credit for the transfer cycle, the queue cycle and the
  // cycle the returned credit is seen, so three entries keep a ready bank busy
  // every cycle without looking at its ready in the scheduler.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(SHARED + XBAR_PORTS + BANKS * OUT_DEPTH + 1);

  logic [XBAR_PORTS-1:0]                in_valid;
  logic [XBAR_PORTS-1:0]                in_ready;
  upd_t [XBAR_PORTS-1:0]                in_upd;
  logic [XBAR_PORTS-1:0][   BANK_W-1:0] in_bank;
  logic [XBAR_PORTS-1:0][    BANKS-1:0] voq_nonempty;
  logic [XBAR_PORTS-1:0][    BANKS-1:0] request;
  logic [XBAR_PORTS-1:0][    BANKS-1:0] grant;
  logic [     BANKS-1:0]                bank_granted;
  logic [     BANKS-1:0]                xfer_valid;
  logic [     BANKS-1:0][    UPD_W-1:0] xfer_data;
  logic [     BANKS-1:0]                avail;
  logic [     BANKS-1:0]                out_valid;
  logic [     BANKS-1:0]                out_ready;
  logic [     BANKS-1:0]                out_pop;
  upd_t [     BANKS-1:0]                out_upd;

  // Output queues and their credits
  logic [     BANKS-1:0][OUT_CNT_W-1:0] credit_used_q;
  logic [     BANKS-1:0][OUT_CNT_W-1:0] out_count_q;
  logic [     BANKS-1:0][OUT_PTR_W-1:0] out_rd_q;
  logic [     BANKS-1:0][OUT_PTR_W-1:0] out_wr_q;

  // Held updates per drain epoch
  logic [    EPOCHS-1:0][   HELD_W-1:0] epoch_held_q;

  // Flatten the streams
  for (genvar i = 0; i < XBAR_PORTS; i++) begin : g_in
    assign in_valid[i] = upd_in[i].valid;
    assign in_upd[i] = upd_in[i].data;
    assign upd_in[i].ready = in_ready[i];
    assign in_bank[i] = basket_bank(in_upd[i].basket);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_out
    assign upd_out[b].valid = out_valid[b];
    assign upd_out[b].data = out_upd[b];
    assign out_ready[b] = upd_out[b].ready;
  end

  sng_xbar_pool #(
      .INPUTS(XBAR_PORTS),
      .BANKS (BANKS),
      .SHARED(SHARED),
      .CAP   (CAP),
      .DATA_W(UPD_W)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_bank     (in_bank),
      .in_data     (in_upd),
      .voq_nonempty(voq_nonempty),
      .grant       (grant),
      .xfer_valid  (xfer_valid),
      .xfer_data   (xfer_data)
  );

  // Request only banks whose output queue has room for the transfer
  always_comb begin
    for (int unsigned i = 0; i < XBAR_PORTS; i++) begin
      request[i] = voq_nonempty[i] & avail;
    end
  end

  sng_islip_sched #(
      .INPUTS (XBAR_PORTS),
      .OUTPUTS(BANKS)
  ) u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .grant  (grant)
  );

  always_comb begin
    bank_granted = '0;
    for (int unsigned i = 0; i < XBAR_PORTS; i++) begin
      bank_granted |= grant[i];
    end
  end

  // Count grants until their update leaves the output queue
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      avail[b] = credit_used_q[b] < OUT_CNT_W'(OUT_DEPTH);
      out_valid[b] = out_count_q[b] != '0;
      out_pop[b] = out_valid[b] && out_ready[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_used_q <= '0;
      out_count_q <= '0;
      out_rd_q <= '0;
      out_wr_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        credit_used_q[b] <= credit_used_q[b] + OUT_CNT_W'(bank_granted[b]) - OUT_CNT_W'(out_pop[b]);
        out_count_q[b] <= out_count_q[b] + OUT_CNT_W'(xfer_valid[b]) - OUT_CNT_W'(out_pop[b]);
        if (xfer_valid[b]) begin
          out_wr_q[b] <= next_slot(out_wr_q[b]);
        end
        if (out_pop[b]) begin
          out_rd_q[b] <= next_slot(out_rd_q[b]);
        end
      end
    end
  end

  // Keep each bank's queue in its own array. One array for all banks would
  // pass the 4,096-bit limit that synthesis sets on indexed flop arrays.
  for (genvar b = 0; b < BANKS; b++) begin : g_queue
    logic [OUT_DEPTH-1:0][UPD_W-1:0] entry_q;

    always_ff @(posedge clk) begin
      if (xfer_valid[b]) begin
        entry_q[out_wr_q[b]] <= xfer_data[b];
      end
    end

    assign out_upd[b] = (out_rd_q[b] < OUT_PTR_W'(OUT_DEPTH)) ? entry_q[out_rd_q[b]] : '0;
  end

  function automatic logic [OUT_PTR_W-1:0] next_slot(input logic [OUT_PTR_W-1:0] slot);
    return (slot == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Count updates held per drain epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_held_q <= '0;
    end else begin
      for (int unsigned e = 0; e < EPOCHS; e++) begin
        logic [HELD_W-1:0] arrived;
        logic [HELD_W-1:0] left;
        arrived = '0;
        left = '0;
        for (int unsigned i = 0; i < XBAR_PORTS; i++) begin
          if (in_valid[i] && in_ready[i] && in_upd[i].order.epoch == EPOCH_W'(e)) begin
            arrived = arrived + 1'b1;
          end
        end
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (out_pop[b] && out_upd[b].order.epoch == EPOCH_W'(e)) begin
            left = left + 1'b1;
          end
        end
        epoch_held_q[e] <= epoch_held_q[e] + arrived - left;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < EPOCHS; e++) begin
      drain.busy[e] = epoch_held_q[e] != '0;
    end
  end

  assign drain.inhibit_valid = 1'b0;
  assign drain.inhibit_epoch = '0;
  assign drain.sweep_done = 1'b0;
  assign drain.sweep_token = '0;

endmodule
