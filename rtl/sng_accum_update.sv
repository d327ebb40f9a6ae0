// Accumulator row update

module sng_accum_update
  import sng_pkg::*;
  import sng_bank_pkg::*;
(
    // The bank has already used the basket to address the row
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_op_t             op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  acc_row_t             row_in,
    input  group_row_t           group_in,
    input  logic     [SLOTS-1:0] mask_in,
    input  logic                 rebuilding_in,
    input  logic                 capture_hit,
    input  logic                 check_hit,
    input  capture_t             capture_in,
    input  capture_group_t       capture_group_in,
    input  logic     [SLOTS-1:0] dropped_in,
    output acc_row_t             row_out,
    output group_row_t           group_out,
    output logic     [SLOTS-1:0] mask_out,
    output logic     [SLOTS-1:0] pending_out,
    output logic                 rebuilding_out,
    output capture_t             capture_out,
    output capture_group_t       capture_group_out,
    output logic                 mismatch,
    output logic                 rebuild
);

  typedef logic [ACC_W-1:0] word_t;

  // Decide a + b - c - d - e == 0 modulo 2^width without a carry chain: three 3:2 levels take the
  // negated operands, their free carry-in bits add the three ones, and a pair sums to zero exactly when
  // each bit's sum equals the carry that the bit below must then give.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic diff_is_zero(input word_t a, input word_t b, input word_t c,
                                        input word_t d, input word_t e, input int unsigned width);
    word_t sum1, carry1, sum2, carry2, sum3, carry3, major1, major2, major3, bit_ok, care;
    sum1   = a ^ b ^ ~c;
    major1 = (a & b) | (a & ~c) | (b & ~c);
    carry1 = {major1[ACC_W-2:0], 1'b1};
    sum2   = sum1 ^ carry1 ^ ~d;
    major2 = (sum1 & carry1) | (sum1 & ~d) | (carry1 & ~d);
    carry2 = {major2[ACC_W-2:0], 1'b1};
    sum3   = sum2 ^ carry2 ^ ~e;
    major3 = (sum2 & carry2) | (sum2 & ~e) | (carry2 & ~e);
    carry3 = {major3[ACC_W-2:0], 1'b1};
    bit_ok = ~((sum3 ^ carry3) ^{(sum3[ACC_W-2:0] | carry3[ACC_W-2:0]), 1'b0});
    care   = (width >= ACC_W) ? '1 : (word_t'(1) << width) - word_t'(1);
    return &(bit_ok | ~care);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Add coverage with a parallel-prefix carry, because a ripple chain of this width does not fit in the stage
  // behind the merge select
  typedef logic [COV_W-1:0] coverage_t;

  function automatic coverage_t coverage_sum(input coverage_t a, input coverage_t b);
    coverage_t generate_bits, propagate_bits, carry_generate, carry_propagate;
    generate_bits   = a & b;
    propagate_bits  = a ^ b;
    carry_generate  = generate_bits;
    carry_propagate = propagate_bits;
    for (int span = 1; span < COV_W; span = span * 2) begin
      // Walk down, so each bit combines with the level below before that bit is overwritten
      for (int index = COV_W - 1; index >= span; index--) begin
        carry_generate[index]  = carry_generate[index] | (carry_propagate[index] & carry_generate[index-span]);
        carry_propagate[index] = carry_propagate[index] & carry_propagate[index-span];
      end
    end
    return propagate_bits ^ {carry_generate[COV_W-2:0], 1'b0};
  endfunction

  logic                         accumulate;
  logic                         etf_overwrite;
  logic                         slot_update;
  logic signed [           1:0] slot_step;
  logic        [SLOT_CNT_W-1:0] slot_count;
  // The check takes the groups from its own port
  /* verilator lint_off UNUSEDSIGNAL */
  capture_t                     held;
  /* verilator lint_on UNUSEDSIGNAL */

  assign accumulate    = (op.op == OP_UPDATE);
  assign etf_overwrite = accumulate && op.etf_write;
  assign slot_update   = accumulate && (op.order.spec || op.undo);

  // Count un-undone contributions, restarting when the mask bit is first set
  always_comb begin
    slot_step = '0;
    if (op.slot_first && op.undo) begin
      slot_step = -2'sd1;
    end else if (op.slot_first && op.tick) begin
      slot_step = 2'sd1;
    end
    slot_count = mask_in[op.order.slot] ? row_in.slot_count[op.order.slot] : '0;
    slot_count = slot_count + SLOT_CNT_W'(slot_step);
  end

  // Merge the update into its group and, when captured, into the capture row
  acc_row_t       merged;
  capture_t       captured;
  group_row_t     merged_group;
  capture_group_t captured_group;
  logic           rate_overwrite;

  assign rate_overwrite = accumulate && op.rate_write;

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_bid_merge (
      .sum_in   (group_in.bid_sum),
      .carry_in (group_in.bid_carry),
      .addend   (op.d_nav_bid),
      .sum_out  (merged_group.bid_sum),
      .carry_out(merged_group.bid_carry)
  );

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_ask_merge (
      .sum_in   (group_in.ask_sum),
      .carry_in (group_in.ask_carry),
      .addend   (op.d_nav_ask),
      .sum_out  (merged_group.ask_sum),
      .carry_out(merged_group.ask_carry)
  );

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_capture_bid_merge (
      .sum_in   (capture_group_in.bid_sum),
      .carry_in (capture_group_in.bid_carry),
      .addend   (op.d_nav_bid),
      .sum_out  (captured_group.bid_sum),
      .carry_out(captured_group.bid_carry)
  );

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_capture_ask_merge (
      .sum_in   (capture_group_in.ask_sum),
      .carry_in (capture_group_in.ask_carry),
      .addend   (op.d_nav_ask),
      .sum_out  (captured_group.ask_sum),
      .carry_out(captured_group.ask_carry)
  );

  // Overwrite the rates on an FX update
  always_comb begin
    merged_group.rate_bid        = group_in.rate_bid;
    merged_group.rate_ask        = group_in.rate_ask;
    captured_group.rates_written = capture_group_in.rates_written;
    captured_group.rate_bid      = capture_group_in.rate_bid;
    captured_group.rate_ask      = capture_group_in.rate_ask;
    if (rate_overwrite) begin
      merged_group.rate_bid        = op.rate_bid;
      merged_group.rate_ask        = op.rate_ask;
      captured_group.rates_written = 1'b1;
      captured_group.rate_bid      = op.rate_bid;
      captured_group.rate_ask      = op.rate_ask;
    end
  end

  always_comb begin
    merged.etf_scaled_bid   = row_in.etf_scaled_bid;
    merged.etf_scaled_ask   = row_in.etf_scaled_ask;
    merged.etf_raw_bid      = row_in.etf_raw_bid;
    merged.etf_raw_ask      = row_in.etf_raw_ask;
    merged.coverage         = coverage_sum(row_in.coverage, op.d_coverage);
    merged.bad_critical     = row_in.bad_critical + op.d_bad_critical;
    merged.slot_count       = row_in.slot_count;

    captured.groups         = capture_in.groups;
    captured.coverage       = coverage_sum(capture_in.coverage, op.d_coverage);
    captured.bad_critical   = capture_in.bad_critical + op.d_bad_critical;
    captured.etf_written    = capture_in.etf_written;
    captured.etf_scaled_bid = capture_in.etf_scaled_bid;
    captured.etf_scaled_ask = capture_in.etf_scaled_ask;
    captured.etf_raw_bid    = capture_in.etf_raw_bid;
    captured.etf_raw_ask    = capture_in.etf_raw_ask;
    captured.slot_change    = capture_in.slot_change;

    if (etf_overwrite) begin
      merged.etf_scaled_bid   = op.etf_scaled_bid;
      merged.etf_scaled_ask   = op.etf_scaled_ask;
      merged.etf_raw_bid      = op.etf_raw_bid;
      merged.etf_raw_ask      = op.etf_raw_ask;
      captured.etf_written    = 1'b1;
      captured.etf_scaled_bid = op.etf_scaled_bid;
      captured.etf_scaled_ask = op.etf_scaled_ask;
      captured.etf_raw_bid    = op.etf_raw_bid;
      captured.etf_raw_ask    = op.etf_raw_ask;
    end

    if (slot_update) begin
      merged.slot_count[op.order.slot] = slot_count;
      captured.slot_change[op.order.slot] = capture_in.slot_change[op.order.slot] + SLOT_CNT_W'(slot_step);
    end
  end

  // Rebuild a swapped or rebuilding basket
  assign rebuild = op.swap || rebuilding_in;

  // Compare the row and the group with the recomputed values plus the capture row, the capture row counting only
  // when the check belongs to the open pass
  capture_t             held_zero;
  capture_group_t       held_group;
  acc_row_t             corrected;
  group_row_t           corrected_group;
  logic     [SLOTS-1:0] rebuild_mask;
  logic     [SLOTS-1:0] read_dropped;
  logic                 etf_equal;
  logic                 rates_equal;
  logic                 group_equal;
  logic                 row_equal;

  assign held_zero    = '0;
  assign held         = check_hit ? capture_in : held_zero;
  assign held_group   = check_hit ? capture_group_in : held_zero.groups[0];
  assign read_dropped = check_hit ? dropped_in : '0;

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_fix_bid_merge (
      .sum_in   (held_group.bid_sum),
      .carry_in (held_group.bid_carry),
      .addend   (op.d_nav_bid),
      .sum_out  (corrected_group.bid_sum),
      .carry_out(corrected_group.bid_carry)
  );

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_fix_ask_merge (
      .sum_in   (held_group.ask_sum),
      .carry_in (held_group.ask_carry),
      .addend   (op.d_nav_ask),
      .sum_out  (corrected_group.ask_sum),
      .carry_out(corrected_group.ask_carry)
  );

  // Keep the dollar group's rates at zero, because it reads as RATE_ONE wherever it is used
  always_comb begin
    if (op.group == GROUP_W'(DOLLAR_GROUP)) begin
      corrected_group.rate_bid = '0;
      corrected_group.rate_ask = '0;
    end else if (held_group.rates_written) begin
      corrected_group.rate_bid = held_group.rate_bid;
      corrected_group.rate_ask = held_group.rate_ask;
    end else begin
      corrected_group.rate_bid = op.rate_bid;
      corrected_group.rate_ask = op.rate_ask;
    end
  end

  always_comb begin
    corrected.coverage     = coverage_sum(op.d_coverage, held.coverage);
    corrected.bad_critical = op.d_bad_critical + held.bad_critical;
    if (held.etf_written) begin
      corrected.etf_scaled_bid = held.etf_scaled_bid;
      corrected.etf_scaled_ask = held.etf_scaled_ask;
      corrected.etf_raw_bid    = held.etf_raw_bid;
      corrected.etf_raw_ask    = held.etf_raw_ask;
    end else begin
      corrected.etf_scaled_bid = op.etf_scaled_bid;
      corrected.etf_scaled_ask = op.etf_scaled_ask;
      corrected.etf_raw_bid    = op.etf_raw_bid;
      corrected.etf_raw_ask    = op.etf_raw_ask;
    end

    // A rebuild sets the counts from the reads plus the pass's own count changes
    corrected.slot_count = row_in.slot_count;
    rebuild_mask         = mask_in;
    if (rebuild) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        corrected.slot_count[slot] = (read_dropped[slot] ? '0 : op.slot_count[slot]) + held.slot_change[slot];
        rebuild_mask[slot] = mask_in[slot] || (corrected.slot_count[slot] != '0);
      end
    end
  end

  assign etf_equal = (row_in.etf_scaled_bid == corrected.etf_scaled_bid) &&
      (row_in.etf_scaled_ask == corrected.etf_scaled_ask) && (row_in.etf_raw_bid == corrected.etf_raw_bid) &&
      (row_in.etf_raw_ask == corrected.etf_raw_ask);

  assign rates_equal = (group_in.rate_bid == corrected_group.rate_bid) &&
      (group_in.rate_ask == corrected_group.rate_ask);

  assign group_equal = diff_is_zero(
      group_in.bid_sum, group_in.bid_carry, op.d_nav_bid, held_group.bid_sum, held_group.bid_carry, ACC_W
  ) && diff_is_zero(
      group_in.ask_sum, group_in.ask_carry, op.d_nav_ask, held_group.ask_sum, held_group.ask_carry, ACC_W
  ) && rates_equal;

  assign row_equal = diff_is_zero(
      ACC_W'(row_in.coverage), '0, ACC_W'(op.d_coverage), ACC_W'(held.coverage), '0, COV_W
  ) && diff_is_zero(
      ACC_W'(row_in.bad_critical),
      '0,
      ACC_W'(op.d_bad_critical),
      ACC_W'(held.bad_critical),
      '0,
      CRIT_W
  ) && etf_equal;

  // Only the first access of a check compares the row fields
  assign mismatch = !group_equal || (op.first && !row_equal);

  // Apply the access
  always_comb begin
    row_out           = row_in;
    group_out         = group_in;
    mask_out          = mask_in;
    rebuilding_out    = rebuilding_in;
    capture_out       = capture_in;
    capture_group_out = capture_group_in;

    unique case (op.op)
      OP_UPDATE: begin
        row_out   = merged;
        group_out = merged_group;
        if (slot_update) begin
          mask_out[op.order.slot] = 1'b1;
        end
        if (capture_hit) begin
          capture_out       = captured;
          capture_group_out = captured_group;
        end
      end
      OP_OPEN: begin
        capture_out       = '0;
        capture_group_out = '0;
        if (op.swap) begin
          rebuilding_out = 1'b1;
        end
      end
      // Write the sum on every check. After a match it holds the row's own values, so the write need not wait
      // for the compare.
      OP_CHECK: begin
        group_out = corrected_group;
        if (op.first) begin
          row_out = corrected;
          if (rebuild) begin
            mask_out       = rebuild_mask;
            rebuilding_out = 1'b0;
          end
        end
      end
      OP_INIT: begin
        group_out             = '0;
        group_out.bid_sum     = op.d_nav_bid;
        group_out.ask_sum     = op.d_nav_ask;
        if (op.first) begin
          row_out              = '0;
          row_out.bad_critical = op.d_bad_critical;
          mask_out             = '0;
          rebuilding_out       = op.rebuilding;
        end
      end
      default: begin
      end
    endcase
  end

  // Flag slots whose contributions are not all undone
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending_out[slot] = mask_out[slot] && (row_out.slot_count[slot] != '0);
    end
  end

endmodule
