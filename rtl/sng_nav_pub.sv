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

  // A basket takes one read per group, all from its bank, so the reads in flight to a bank are always a run of
  // consecutive window slots
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned COUNT_W = $clog2(WINDOW + 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(FX_GROUPS - 1);

  typedef struct packed {
    group_row_t       group;
    logic [COV_W-1:0] coverage;
    logic             crit_ok;
    logic             rebuilding;
    logic             speculative;
  } sample_t;

  // Read issue
  logic     [BASKET_W-1:0]               issue_q;
  logic     [ GROUP_W-1:0]               issue_group_q;
  logic     [WINDOW_W-1:0]               issue_slot_q;
  logic                                  present_q;
  logic     [        15:0]               wait_q;
  logic     [        15:0]               wait_next;
  logic     [ COUNT_W-1:0]               inflight_q;
  logic     [ COUNT_W-1:0]               inflight_next;
  logic     [ GROUP_W-1:0]               group_next;
  logic     [   BANKS-1:0]               req_ready;
  logic                                  issued;
  logic                                  want_next;

  // Responses by bank
  logic     [   BANKS-1:0]               rsp_valid;
  sample_t  [   BANKS-1:0]               rsp_sample;
  logic     [   BANKS-1:0][WINDOW_W-1:0] bank_slot_q;

  // Reorder window
  sample_t  [  WINDOW-1:0]               entry_q;
  logic     [  WINDOW-1:0]               entry_valid_q;
  logic     [WINDOW_W-1:0]               head_q;
  logic     [ GROUP_W-1:0]               head_group_q;
  logic                                  take;
  logic     [        15:0]               interval_wait;

  // Head stage, one sample out of the window
  logic                                  head_valid_q;
  logic     [ GROUP_W-1:0]               head_stage_group_q;
  sample_t                               head_stage_q;
  logic                                  head_move;

  // Operand stage, one group a cycle
  logic                                  operand_valid_q;
  logic                                  operand_first_q;
  logic                                  operand_last_q;
  logic     [   ACC_W-1:0]               value_bid_q;
  logic     [   ACC_W-1:0]               value_ask_q;
  logic     [ PRICE_W-1:0]               rate_bid_q;
  logic     [ PRICE_W-1:0]               rate_ask_q;
  logic     [   ACC_W-1:0]               value_bid;
  logic     [   ACC_W-1:0]               value_ask;
  logic     [ PRICE_W-1:0]               head_rate_bid;
  logic     [ PRICE_W-1:0]               head_rate_ask;
  logic                                  operand_free;
  logic                                  step;
  logic                                  advance;
  logic     [   COV_W-1:0]               basket_coverage_q;
  logic     [        15:0]               basket_flags_q;

  // Accumulators of the converted values, carry-save
  logic     [ VALUE_W-1:0]               bid_sum_q;
  logic     [ VALUE_W-1:0]               bid_carry_q;
  logic     [ VALUE_W-1:0]               ask_sum_q;
  logic     [ VALUE_W-1:0]               ask_carry_q;
  logic     [ VALUE_W-1:0]               bid_mac_sum;
  logic     [ VALUE_W-1:0]               bid_mac_carry;
  logic     [ VALUE_W-1:0]               ask_mac_sum;
  logic     [ VALUE_W-1:0]               ask_mac_carry;

  // Message
  logic                                  final_q;
  logic                                  final_fire;
  logic     [   COV_W-1:0]               final_coverage_q;
  logic     [        15:0]               final_flags_q;
  logic     [ VALUE_W-1:0]               v_bid;
  logic     [ VALUE_W-1:0]               v_ask;
  logic     [BASKET_W-1:0]               out_basket_q;
  logic     [        15:0]               emit_wait_q;
  logic                                  out_valid_q;
  logic                                  out_advance;
  nav_msg_t                              out_msg_q;

  if ((WINDOW < 2) || (WINDOW > FX_GROUPS) || (WINDOW != (1 << WINDOW_W))) begin : g_window_check
    $error("WINDOW must be a power of two from 2 to FX_GROUPS");
  end

  // Connect the bank ports
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bg[bank].req_valid = present_q && (basket_bank(issue_q) == BANK_W'(bank));
    assign bg[bank].req = '{
            op: BG_READ,
            row: basket_row(issue_q),
            group: issue_group_q,
            cash: '0,
            bad_critical: '0,
            rebuilding: 1'b0
        };
    assign req_ready[bank] = bg[bank].req_ready;
    assign rsp_valid[bank] = bg[bank].rsp_valid;
    assign rsp_sample[bank] = '{
            group: bg[bank].rsp.group,
            coverage: bg[bank].rsp.row.coverage,
            crit_ok: bg[bank].rsp.row.bad_critical == '0,
            rebuilding: bg[bank].rsp.rebuilding,
            speculative: |bg[bank].rsp.slot_mask
        };
  end

  assign issued = present_q && req_ready[basket_bank(issue_q)];

  // Start a basket's reads every publish_interval cycles at most, back to back when the interval is 0 or 1. A
  // basket's later groups follow as the window allows, also after publishing is turned off.
  assign interval_wait = (cfg.publish_interval == '0) ? '0 : cfg.publish_interval - 1'b1;
  assign wait_next = (issued && (issue_group_q == '0)) ? interval_wait : (wait_q != '0) ? wait_q - 1'b1 : '0;
  assign group_next = issued ? issue_group_q + 1'b1 : issue_group_q;
  assign inflight_next = inflight_q + COUNT_W'(issued) - COUNT_W'(take);
  assign want_next = (group_next != '0) || (cfg.publish_enable && (wait_next == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      issue_group_q <= '0;
      issue_slot_q <= '0;
      present_q <= 1'b0;
      wait_q <= '0;
    end else begin
      wait_q <= wait_next;
      issue_group_q <= group_next;
      if (issued) begin
        issue_slot_q <= issue_slot_q + 1'b1;
        if (issue_group_q == LAST_GROUP) begin
          issue_q <= issue_q + 1'b1;
        end
      end
      if (!present_q || issued) begin
        present_q <= want_next && (inflight_next < COUNT_W'(WINDOW));
      end
    end
  end

  // Point each bank at the slot of its next answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_slot_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (issued && (issue_group_q == '0) && (basket_bank(issue_q) == BANK_W'(bank))) begin
          bank_slot_q[bank] <= issue_slot_q;
        end else if (rsp_valid[bank]) begin
          bank_slot_q[bank] <= bank_slot_q[bank] + 1'b1;
        end
      end
    end
  end

  // Collect responses and take them in read order
  assign head_move = head_valid_q && operand_free;
  assign take = entry_valid_q[head_q] && (!head_valid_q || head_move);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      head_q <= '0;
      head_group_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rsp_valid[bank]) begin
          entry_valid_q[bank_slot_q[bank]] <= 1'b1;
        end
      end
      if (take) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
        head_group_q <= head_group_q + 1'b1;
      end
      inflight_q <= inflight_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (rsp_valid[bank]) begin
        entry_q[bank_slot_q[bank]] <= rsp_sample[bank];
      end
    end
  end

  // Hold the head sample apart from the window, so that its mux and the value adders sit in different stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (take) begin
      head_valid_q <= 1'b1;
    end else if (head_move) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      head_stage_q <= entry_q[head_q];
      head_stage_group_q <= head_group_q;
    end
  end

  // Read each value as its carry-save pair summed modulo 2^80
  /* verilator lint_off UNUSEDSIGNAL */
  logic value_bid_wrap;
  logic value_ask_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_prefix_add #(
      .WIDTH(ACC_W)
  ) u_value_bid (
      .a        (head_stage_q.group.bid_sum),
      .b        (head_stage_q.group.bid_carry),
      .carry_in (1'b0),
      .sum      (value_bid),
      .carry_out(value_bid_wrap)
  );

  sng_prefix_add #(
      .WIDTH(ACC_W)
  ) u_value_ask (
      .a        (head_stage_q.group.ask_sum),
      .b        (head_stage_q.group.ask_carry),
      .carry_in (1'b0),
      .sum      (value_ask),
      .carry_out(value_ask_wrap)
  );

  // Pick each side's rate by the sign of its value, the dollar group at exactly one
  always_comb begin
    head_rate_bid = head_stage_q.group.rate_bid;
    head_rate_ask = head_stage_q.group.rate_ask;
    if (head_stage_group_q == GROUP_W'(DOLLAR_GROUP)) begin
      head_rate_bid = RATE_ONE;
      head_rate_ask = RATE_ONE;
    end
  end

  // Hold the operands of one group, and stall while the last basket waits for the output
  assign final_fire = final_q && out_advance && (emit_wait_q == '0);
  assign advance = !final_q || final_fire;
  assign step = operand_valid_q && advance;
  assign operand_free = !operand_valid_q || step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else if (head_move) begin
      operand_valid_q <= 1'b1;
    end else if (step) begin
      operand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_move) begin
      operand_first_q <= head_stage_group_q == '0;
      operand_last_q <= head_stage_group_q == LAST_GROUP;
      value_bid_q <= value_bid;
      value_ask_q <= value_ask;
      rate_bid_q <= value_bid[ACC_W-1] ? head_rate_ask : head_rate_bid;
      rate_ask_q <= value_ask[ACC_W-1] ? head_rate_bid : head_rate_ask;
      if (head_stage_group_q == '0) begin
        basket_coverage_q <= head_stage_q.coverage;
        basket_flags_q <= '0;
        basket_flags_q[NAV_FLAG_CRIT_OK] <= head_stage_q.crit_ok;
        basket_flags_q[NAV_FLAG_REBUILDING] <= head_stage_q.rebuilding;
        basket_flags_q[NAV_FLAG_SPECULATIVE] <= head_stage_q.speculative;
      end
    end
  end

  // Convert and accumulate both sides, starting each basket from zero
  sng_nav_pub_mac u_bid_mac (
      .value    (value_bid_q),
      .rate     (rate_bid_q),
      .acc_sum  (operand_first_q ? '0 : bid_sum_q),
      .acc_carry(operand_first_q ? '0 : bid_carry_q),
      .sum      (bid_mac_sum),
      .carry    (bid_mac_carry)
  );

  sng_nav_pub_mac u_ask_mac (
      .value    (value_ask_q),
      .rate     (rate_ask_q),
      .acc_sum  (operand_first_q ? '0 : ask_sum_q),
      .acc_carry(operand_first_q ? '0 : ask_carry_q),
      .sum      (ask_mac_sum),
      .carry    (ask_mac_carry)
  );

  always_ff @(posedge clk) begin
    if (step) begin
      bid_sum_q   <= bid_mac_sum;
      bid_carry_q <= bid_mac_carry;
      ask_sum_q   <= ask_mac_sum;
      ask_carry_q <= ask_mac_carry;
    end
  end

  // Finish the basket after its last group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_q <= 1'b0;
    end else if (step && operand_last_q) begin
      final_q <= 1'b1;
    end else if (final_fire) begin
      final_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step && operand_last_q) begin
      final_coverage_q <= basket_coverage_q;
      final_flags_q <= basket_flags_q;
    end
  end

  // Resolve the totals into the message
  /* verilator lint_off UNUSEDSIGNAL */
  logic total_bid_wrap;
  logic total_ask_wrap;
  /* verilator lint_on UNUSEDSIGNAL */

  sng_prefix_add #(
      .WIDTH(VALUE_W)
  ) u_total_bid (
      .a        (bid_sum_q),
      .b        (bid_carry_q),
      .carry_in (1'b0),
      .sum      (v_bid),
      .carry_out(total_bid_wrap)
  );

  sng_prefix_add #(
      .WIDTH(VALUE_W)
  ) u_total_ask (
      .a        (ask_sum_q),
      .b        (ask_carry_q),
      .carry_in (1'b0),
      .sum      (v_ask),
      .carry_out(total_ask_wrap)
  );

  // Start one message every publish_interval cycles at most
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_wait_q <= '0;
    end else if (final_fire) begin
      emit_wait_q <= interval_wait;
    end else if (emit_wait_q != '0) begin
      emit_wait_q <= emit_wait_q - 1'b1;
    end
  end

  assign out_advance = !out_valid_q || m_nav_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_basket_q <= '0;
    end else begin
      if (out_advance) begin
        out_valid_q <= final_fire;
      end
      if (final_fire) begin
        out_basket_q <= out_basket_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (final_fire) begin
      out_msg_q <= '{
          reserved_basket: '0,
          basket: out_basket_q,
          flags: final_flags_q,
          coverage: final_coverage_q,
          reserved: '0,
          v_bid: v_bid,
          v_ask: v_ask
      };
    end
  end

  // Hold tvalid low from the first cycle of a reset
  assign m_nav_tvalid = rst_n && out_valid_q;
  assign m_nav_tdata  = out_msg_q;

endmodule
