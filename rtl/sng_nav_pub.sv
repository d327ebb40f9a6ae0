// NAV publisher

module sng_nav_pub
  import sng_pkg::*;
#(
    parameter int unsigned WINDOW = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Only the publish fields of the configuration are used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                      cfg,
    // verilator lint_on UNUSEDSIGNAL
           sng_bg_if.host             bg          [BANKS],
    output logic          [NAV_W-1:0] m_nav_tdata,
    output logic                      m_nav_tvalid,
    input  logic                      m_nav_tready
);

  // Reads in flight go to consecutive baskets, so WINDOW up to BANKS keeps one read a bank
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned HALF_W = ACC_W / 2;

  typedef struct packed {
    logic [ACC_W-1:0] bid_sum;
    logic [ACC_W-1:0] bid_carry;
    logic [ACC_W-1:0] ask_sum;
    logic [ACC_W-1:0] ask_carry;
    logic [COV_W-1:0] coverage;
    logic             crit_ok;
    logic             rebuilding;
    logic             speculative;
  } sample_t;

  // Read issue
  logic     [BASKET_W-1:0]               issue_q;
  logic                                  present_q;
  logic     [        15:0]               wait_q;
  logic     [ COUNT_W-1:0]               inflight_q;
  logic     [   BANKS-1:0]               req_ready;
  logic                                  issued;

  // Responses by bank
  logic     [   BANKS-1:0]               rsp_valid;
  sample_t  [   BANKS-1:0]               rsp_sample;
  logic     [   BANKS-1:0][WINDOW_W-1:0] bank_entry_q;

  // Reorder window
  sample_t  [  WINDOW-1:0]               entry_q;
  logic     [  WINDOW-1:0]               entry_valid_q;
  logic     [BASKET_W-1:0]               emit_q;
  logic     [WINDOW_W-1:0]               head;
  logic                                  emit;
  logic     [        15:0]               emit_wait_q;
  logic     [        15:0]               interval_wait;
  logic                                  room_next;

  // Carry-propagate add, low halves then high halves
  logic                                  low_valid_q;
  logic     [BASKET_W-1:0]               low_basket_q;
  logic     [  HALF_W-1:0]               high_bid_sum_q;
  logic     [  HALF_W-1:0]               high_bid_carry_q;
  logic     [  HALF_W-1:0]               high_ask_sum_q;
  logic     [  HALF_W-1:0]               high_ask_carry_q;
  logic     [   COV_W-1:0]               low_coverage_q;
  logic     [        15:0]               low_flags_q;
  logic     [    HALF_W:0]               low_bid_q;
  logic     [    HALF_W:0]               low_ask_q;
  logic                                  out_valid_q;
  nav_msg_t                              out_msg_q;
  logic                                  out_advance;
  logic                                  low_advance;
  logic     [  HALF_W-1:0]               high_bid;
  logic     [  HALF_W-1:0]               high_ask;
  sample_t                               head_sample;

  if ((WINDOW < 2) || (WINDOW > BANKS) || (WINDOW != (1 << WINDOW_W))) begin : g_window_check
    $error("WINDOW must be a power of two from 2 to BANKS");
  end

  // Connect the bank ports
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bg[bank].req_valid = present_q && (basket_bank(issue_q) == BANK_W'(bank));
    assign bg[bank].req = '{
            op: BG_READ,
            row: basket_row(issue_q),
            cash: '0,
            bad_critical: '0,
            rebuilding: 1'b0
        };
    assign req_ready[bank] = bg[bank].req_ready;
    assign rsp_valid[bank] = bg[bank].rsp_valid;
    assign rsp_sample[bank] = '{
            bid_sum: bg[bank].rsp.row.nav_bid_sum,
            bid_carry: bg[bank].rsp.row.nav_bid_carry,
            ask_sum: bg[bank].rsp.row.nav_ask_sum,
            ask_carry: bg[bank].rsp.row.nav_ask_carry,
            coverage: bg[bank].rsp.row.coverage,
            crit_ok: bg[bank].rsp.row.bad_critical == '0,
            rebuilding: bg[bank].rsp.rebuilding,
            speculative: |bg[bank].rsp.slot_mask
        };
  end

  assign issued = present_q && req_ready[basket_bank(issue_q)];

  // Start one read every publish_interval cycles at most, back to back when the interval is 0 or 1
  assign interval_wait = (cfg.publish_interval == '0) ? '0 : cfg.publish_interval - 1'b1;
  assign room_next = (inflight_q + COUNT_W'(1)) < COUNT_W'(WINDOW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      present_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (issued) begin
        present_q <= cfg.publish_enable && (interval_wait == '0) && room_next;
        issue_q <= issue_q + 1'b1;
        wait_q <= interval_wait;
      end else if (!present_q && cfg.publish_enable && (wait_q == '0) && (inflight_q < COUNT_W'(WINDOW))) begin
        present_q <= 1'b1;
      end
      if (!issued && (wait_q != '0)) begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  // Remember which window entry each bank answers into
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (issued && (basket_bank(issue_q) == BANK_W'(bank))) begin
        bank_entry_q[bank] <= issue_q[WINDOW_W-1:0];
      end
    end
  end

  // Collect responses and release them in basket order
  assign head = emit_q[WINDOW_W-1:0];
  assign head_sample = entry_q[head];
  assign emit = entry_valid_q[head] && low_advance && (emit_wait_q == '0);

  // Start one message every publish_interval cycles at most
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_wait_q <= '0;
    end else if (emit) begin
      emit_wait_q <= interval_wait;
    end else if (emit_wait_q != '0) begin
      emit_wait_q <= emit_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      emit_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rsp_valid[bank]) begin
          entry_valid_q[bank_entry_q[bank]] <= 1'b1;
        end
      end
      if (emit) begin
        entry_valid_q[head] <= 1'b0;
        emit_q <= emit_q + 1'b1;
      end
      inflight_q <= inflight_q + COUNT_W'(issued) - COUNT_W'(emit);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (rsp_valid[bank]) begin
        entry_q[bank_entry_q[bank]] <= rsp_sample[bank];
      end
    end
  end

  // Advance the add pipeline when the output can move
  assign out_advance = !out_valid_q || m_nav_tready;
  assign low_advance = !low_valid_q || out_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (low_advance) begin
        low_valid_q <= emit;
      end
      if (out_advance) begin
        out_valid_q <= low_valid_q;
      end
    end
  end

  // Add the low halves
  always_ff @(posedge clk) begin
    if (emit) begin
      low_basket_q <= emit_q;
      high_bid_sum_q <= head_sample.bid_sum[ACC_W-1:HALF_W];
      high_bid_carry_q <= head_sample.bid_carry[ACC_W-1:HALF_W];
      high_ask_sum_q <= head_sample.ask_sum[ACC_W-1:HALF_W];
      high_ask_carry_q <= head_sample.ask_carry[ACC_W-1:HALF_W];
      low_coverage_q <= head_sample.coverage;
      low_flags_q <= '0;
      low_flags_q[NAV_FLAG_CRIT_OK] <= head_sample.crit_ok;
      low_flags_q[NAV_FLAG_REBUILDING] <= head_sample.rebuilding;
      low_flags_q[NAV_FLAG_SPECULATIVE] <= head_sample.speculative;
      low_bid_q <= (HALF_W + 1)'(head_sample.bid_sum[HALF_W-1:0])
                   + (HALF_W + 1)'(head_sample.bid_carry[HALF_W-1:0]);
      low_ask_q <= (HALF_W + 1)'(head_sample.ask_sum[HALF_W-1:0])
                   + (HALF_W + 1)'(head_sample.ask_carry[HALF_W-1:0]);
    end
  end

  // Add the high halves with the low carries
  assign high_bid = high_bid_sum_q + high_bid_carry_q + HALF_W'(low_bid_q[HALF_W]);
  assign high_ask = high_ask_sum_q + high_ask_carry_q + HALF_W'(low_ask_q[HALF_W]);

  always_ff @(posedge clk) begin
    if (out_advance && low_valid_q) begin
      out_msg_q <= '{
          reserved_basket: '0,
          basket: low_basket_q,
          flags: low_flags_q,
          coverage: low_coverage_q,
          reserved: '0,
          nav_bid: {high_bid, low_bid_q[HALF_W-1:0]},
          nav_ask: {high_ask, low_ask_q[HALF_W-1:0]}
      };
    end
  end

  assign m_nav_tvalid = out_valid_q;
  assign m_nav_tdata  = out_msg_q;

endmodule
