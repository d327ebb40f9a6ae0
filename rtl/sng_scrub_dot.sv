// Scrubber basket recompute

module sng_scrub_dot
  import sng_pkg::*;
  import sng_scrub_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic                            stop,
    input  logic         [SCRUB_ADDR_W-1:0] first,
    input  logic         [ SCRUB_LEN_W-1:0] count,
    input  logic signed  [      CASH_W-1:0] cash,
    output logic                            list_rd_valid,
    output logic         [SCRUB_ADDR_W-1:0] list_rd_addr,
    input  logic                            list_rd_grant,
    input  scrub_entry_t                    list_rd_data,
    input  logic                            list_rd_bad,
    output logic         [      SLICES-1:0] leg_req_valid,
    output logic         [       LEG_W-1:0] leg_req_leg,
    input  logic         [      SLICES-1:0] leg_req_ready,
    input  logic         [      SLICES-1:0] leg_rsp_valid,
    input  leg_view_t    [      SLICES-1:0] leg_rsp,
    input  logic         [       SLOTS-1:0] slot_clear,
    output logic                            done,
    output logic                            order_error,
    output logic                            entry_error,
    output logic                            leg_error,
    output logic                            fx_error,
    output scrub_sum_t                      result
);

  localparam int unsigned FETCH_DEPTH = 8;
  localparam int unsigned FETCH_PTR_W = $clog2(FETCH_DEPTH);
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned ROB_DEPTH = 8;
  localparam int unsigned ROB_PTR_W = $clog2(ROB_DEPTH);
  localparam int unsigned ROB_COUNT_W = $clog2(ROB_DEPTH + 1);
  localparam int unsigned MUL_STAGES = 3;
  localparam int unsigned PRICE_EXT_W = PRICE_W + 1;
  localparam int unsigned MUL_W = WEIGHT_W + PRICE_EXT_W;

  typedef enum logic [1:0] {
    DOT_IDLE,
    DOT_RUN,
    DOT_FLUSH
  } dot_state_e;

  dot_state_e                   state_q;
  logic       [SCRUB_LEN_W-1:0] fetch_left_q;
  logic       [SCRUB_LEN_W-1:0] total_q;
  logic       [SCRUB_LEN_W-1:0] summed_q;
  logic                         stopping_q;
  logic                         fetch_take;
  logic                         begin_run;
  logic                         quiet;

  assign begin_run = start && (state_q == DOT_IDLE);

  // Track the recompute
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DOT_IDLE;
    end else begin
      unique case (state_q)
        DOT_IDLE: begin
          if (start) begin
            state_q <= DOT_RUN;
          end
        end
        DOT_RUN: begin
          if ((summed_q == total_q) || (stopping_q && quiet)) begin
            state_q <= DOT_FLUSH;
          end
        end
        default: begin
          state_q <= DOT_IDLE;
        end
      endcase
    end
  end

  assign done = state_q == DOT_FLUSH;

  // Fetch the basket's entries from the list memory
  logic         [FETCH_COUNT_W-1:0] fetch_count_q;
  logic         [ LIST_LATENCY-1:0] fetch_inflight_q;
  logic         [FETCH_COUNT_W-1:0] inflight_count;
  logic                             fetch_arrive;
  logic         [  FETCH_PTR_W-1:0] fetch_wr_q;
  logic         [  FETCH_PTR_W-1:0] fetch_rd_q;
  scrub_entry_t                     fetch_q          [FETCH_DEPTH];
  logic         [  FETCH_DEPTH-1:0] fetch_bad_q;
  logic                             fetch_pop;
  logic                             offered_q;
  scrub_entry_t                     head;
  logic                             head_valid;
  logic                             head_bad;
  logic         [      SLICE_W-1:0] head_slice;
  logic         [        LEG_W-1:0] head_leg;

  assign list_rd_valid = (state_q == DOT_RUN) && !stopping_q && (fetch_left_q != '0) &&
      (32'(fetch_count_q) + 32'(inflight_count) < FETCH_DEPTH);
  assign fetch_take = list_rd_valid && list_rd_grant;
  assign fetch_arrive = fetch_inflight_q[LIST_LATENCY-1];
  assign inflight_count = FETCH_COUNT_W'($countones(fetch_inflight_q));

  // Follow each granted read until its word arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_inflight_q <= '0;
    end else begin
      fetch_inflight_q <= {fetch_inflight_q[LIST_LATENCY-2:0], fetch_take};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_left_q  <= '0;
      total_q       <= '0;
      fetch_count_q <= '0;
      fetch_wr_q    <= '0;
      fetch_rd_q    <= '0;
    end else if (begin_run) begin
      fetch_left_q  <= count;
      total_q       <= count;
      fetch_count_q <= '0;
      fetch_wr_q    <= '0;
      fetch_rd_q    <= '0;
    end else begin
      if (fetch_take) begin
        fetch_left_q <= fetch_left_q - 1'b1;
      end
      if (fetch_arrive) begin
        fetch_wr_q <= fetch_wr_q + 1'b1;
      end
      if (fetch_pop) begin
        fetch_rd_q <= fetch_rd_q + 1'b1;
      end
      fetch_count_q <= fetch_count_q + FETCH_COUNT_W'(fetch_arrive) - FETCH_COUNT_W'(fetch_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (begin_run) begin
      list_rd_addr <= first;
    end else if (fetch_take) begin
      list_rd_addr <= list_rd_addr + 1'b1;
    end
    if (fetch_arrive) begin
      fetch_q[fetch_wr_q]     <= list_rd_data;
      fetch_bad_q[fetch_wr_q] <= list_rd_bad;
    end
  end

  assign head       = fetch_q[fetch_rd_q];
  assign head_bad   = fetch_bad_q[fetch_rd_q];
  // A read offered to a slice stays offered until taken, even once the recompute is stopping
  assign head_valid = (state_q == DOT_RUN) && (!stopping_q || offered_q) && (fetch_count_q != '0);
  assign head_slice = head.leg[GLEG_W-1:LEG_W];
  assign head_leg   = head.leg[LEG_W-1:0];

  // Check the sort order and the entry's kind and group before an entry is read
  logic [   GLEG_W-1:0] last_key_q;
  logic                 have_last_q;
  logic                 out_of_order;
  logic                 kind_bad;
  logic                 head_stop;
  logic                 leg_bad;
  logic [FX_GROUPS-1:0] fx_seen_q;
  logic [FX_GROUPS-1:0] priced_q;
  logic                 fx_stop_q;

  assign out_of_order = (32'(head_leg) >= LEGS_PER_SLICE) || (have_last_q && (head.leg <= last_key_q));

  always_comb begin
    unique case (head.kind)
      ENTRY_NORMAL: kind_bad = 1'b0;
      ENTRY_ETF:    kind_bad = head.group != GROUP_W'(DOLLAR_GROUP);
      ENTRY_FX:     kind_bad = (head.group == GROUP_W'(DOLLAR_GROUP)) || fx_seen_q[head.group];
      default:      kind_bad = 1'b1;
    endcase
  end

  assign head_stop = head_bad || out_of_order || kind_bad;

  // Flag a foreign group that holds normal entries but no FX entry once the whole list is in
  assign fx_error = fx_stop_q || ((priced_q & ~fx_seen_q & ~FX_GROUPS'(1)) != '0);

  always_comb begin
    leg_bad = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      leg_bad = leg_bad || (leg_rsp_valid[slice] && leg_rsp[slice].ecc_bad);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_last_q <= 1'b0;
      stopping_q  <= 1'b0;
      order_error <= 1'b0;
      entry_error <= 1'b0;
      leg_error   <= 1'b0;
      fx_stop_q   <= 1'b0;
      fx_seen_q   <= '0;
      priced_q    <= '0;
    end else if (begin_run) begin
      have_last_q <= 1'b0;
      stopping_q  <= 1'b0;
      order_error <= 1'b0;
      entry_error <= 1'b0;
      leg_error   <= 1'b0;
      fx_stop_q   <= 1'b0;
      fx_seen_q   <= '0;
      priced_q    <= '0;
    end else begin
      if (fetch_pop) begin
        have_last_q <= 1'b1;
        if (head.kind == ENTRY_FX) begin
          fx_seen_q[head.group] <= 1'b1;
        end
        if (head.kind == ENTRY_NORMAL) begin
          priced_q[head.group] <= 1'b1;
        end
      end
      if (head_valid && head_bad) begin
        stopping_q  <= 1'b1;
        entry_error <= 1'b1;
      end else if (head_valid && out_of_order) begin
        stopping_q  <= 1'b1;
        order_error <= 1'b1;
      end else if (head_valid && kind_bad) begin
        stopping_q <= 1'b1;
        fx_stop_q  <= 1'b1;
      end
      if ((state_q == DOT_RUN) && leg_bad) begin
        stopping_q <= 1'b1;
        leg_error  <= 1'b1;
      end
      if ((state_q == DOT_RUN) && stop) begin
        stopping_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pop) begin
      last_key_q <= head.leg;
    end
  end

  // Ask the entry's slice for its leg, keeping the term in that slice's queue
  logic        [SLICES-1:0][ROB_COUNT_W-1:0] held_q;
  logic        [SLICES-1:0][ROB_COUNT_W-1:0] answered_q;
  logic        [SLICES-1:0][  ROB_PTR_W-1:0] rob_wr_q;
  logic        [SLICES-1:0][  ROB_PTR_W-1:0] rob_rsp_q;
  logic        [SLICES-1:0][  ROB_PTR_W-1:0] rob_rd_q;
  scrub_term_t [SLICES-1:0][  ROB_DEPTH-1:0] term_q;
  leg_view_t   [SLICES-1:0][  ROB_DEPTH-1:0] view_q;
  logic        [SLICES-1:0]                  push;
  logic        [SLICES-1:0]                  pop;
  logic        [SLICES-1:0]                  slice_empty;

  assign leg_req_leg = head_leg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= (leg_req_valid & ~leg_req_ready) != '0;
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign leg_req_valid[slice] = rst_n && head_valid && !head_stop &&
        (head_slice == SLICE_W'(slice)) && (32'(held_q[slice]) < ROB_DEPTH);
    assign push[slice] = leg_req_valid[slice] && leg_req_ready[slice];
    assign slice_empty[slice] = held_q[slice] == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[slice]     <= '0;
        answered_q[slice] <= '0;
        rob_wr_q[slice]   <= '0;
        rob_rsp_q[slice]  <= '0;
        rob_rd_q[slice]   <= '0;
      end else begin
        if (push[slice]) begin
          rob_wr_q[slice] <= rob_wr_q[slice] + 1'b1;
        end
        if (leg_rsp_valid[slice]) begin
          rob_rsp_q[slice] <= rob_rsp_q[slice] + 1'b1;
        end
        if (pop[slice]) begin
          rob_rd_q[slice] <= rob_rd_q[slice] + 1'b1;
        end
        held_q[slice] <= held_q[slice] + ROB_COUNT_W'(push[slice]) - ROB_COUNT_W'(pop[slice]);
        answered_q[slice] <= answered_q[slice] + ROB_COUNT_W'(leg_rsp_valid[slice]) -
            ROB_COUNT_W'(pop[slice]);
      end
    end

    always_ff @(posedge clk) begin
      if (push[slice]) begin
        term_q[slice][rob_wr_q[slice]] <= '{
            group: head.group,
            weight: head.weight,
            critical: head.critical,
            kind: head.kind
        };
      end
      if (leg_rsp_valid[slice]) begin
        view_q[slice][rob_rsp_q[slice]] <= leg_rsp[slice];
      end
    end
  end

  assign fetch_pop = |push;

  // Take one answered term a cycle, rotating over the slices
  logic [SLICE_W-1:0] last_q;
  logic [SLICE_W-1:0] pick;
  logic               pick_valid;

  always_comb begin
    pick       = last_q;
    pick_valid = 1'b0;
    for (int offset = SLICES; offset >= 1; offset--) begin
      if (answered_q[SLICE_W'(32'(last_q)+offset)] != '0) begin
        pick       = SLICE_W'(32'(last_q) + offset);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    pop = '0;
    if (pick_valid) begin
      pop[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (pick_valid) begin
      last_q <= pick;
    end
  end

  // Register the term with its leg, swapping the prices of a short normal leg
  logic                          s0_valid_q;
  scrub_term_t                   s0_term_q;
  // The slot fields of a view are counted on arrival, not here
  /* verilator lint_off UNUSEDSIGNAL */
  leg_view_t                     s0_view_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PRICE_EXT_W-1:0] bid_side_q;
  logic signed [PRICE_EXT_W-1:0] ask_side_q;
  scrub_term_t                   picked_term;
  leg_view_t                     picked_view;
  logic                          short_leg;

  assign picked_term = term_q[pick][rob_rd_q[pick]];
  assign picked_view = view_q[pick][rob_rd_q[pick]];
  assign short_leg   = picked_term.weight[WEIGHT_W-1] && (picked_term.kind == ENTRY_NORMAL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      s0_term_q  <= picked_term;
      s0_view_q  <= picked_view;
      bid_side_q <= PRICE_EXT_W'(short_leg ? picked_view.ask : picked_view.bid);
      ask_side_q <= PRICE_EXT_W'(short_leg ? picked_view.bid : picked_view.ask);
    end
  end

  logic signed [MUL_W-1:0] bid_product;
  logic signed [MUL_W-1:0] ask_product;

  sng_mul_32x33 u_bid_mul (
      .clk(clk),
      .a  (s0_term_q.weight),
      .b  (bid_side_q),
      .p  (bid_product)
  );

  sng_mul_32x33 u_ask_mul (
      .clk(clk),
      .a  (s0_term_q.weight),
      .b  (ask_side_q),
      .p  (ask_product)
  );

  // Carry the term beside the multipliers
  typedef struct packed {
    entry_kind_e               kind;
    logic [GROUP_W-1:0]        group;
    logic                      bad;
    logic [WEIGHT_W-1:0]       coverage;
    logic signed [PRICE_W-1:0] bid;
    logic signed [PRICE_W-1:0] ask;
  } side_t;

  logic  [MUL_STAGES-1:0] side_valid_q;
  side_t [MUL_STAGES-1:0] side_q;
  side_t                  side_in;

  // Count ETF and FX entries as critical and give them no coverage
  always_comb begin
    side_in.kind     = s0_term_q.kind;
    side_in.group    = s0_term_q.group;
    side_in.bad      = (s0_term_q.critical || (s0_term_q.kind != ENTRY_NORMAL)) && !s0_view_q.counted_fresh;
    side_in.coverage = '0;
    if ((s0_term_q.kind == ENTRY_NORMAL) && s0_view_q.counted_fresh) begin
      side_in.coverage = s0_term_q.weight[WEIGHT_W-1] ? WEIGHT_W'(-s0_term_q.weight) : s0_term_q.weight;
    end
    side_in.bid = s0_view_q.bid;
    side_in.ask = s0_view_q.ask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[MUL_STAGES-2:0], s0_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {side_q[MUL_STAGES-2:0], side_in};
  end

  // A stopped run also waits for its list reads, so none lands in the next run's queue
  assign quiet = (&slice_empty) && !s0_valid_q && (side_valid_q == '0) && !offered_q &&
      (fetch_inflight_q == '0);

  // Accumulate each group in two halves
  // The carry out of the low half enters the high half a cycle later, so no 80-bit chain is built. One idle
  // cycle after the last term settles the sums.
  // The group is read a stage before the sums, and the rest of that stage's term at the sums
  /* verilator lint_off UNUSEDSIGNAL */
  side_t                                                 side;
  side_t                                                 side_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  term_valid;
  logic  [FX_GROUPS-1:0]                                 bid_take_q;
  logic  [FX_GROUPS-1:0]                                 ask_take_q;
  logic  [FX_GROUPS-1:0]                                 fx_take_q;
  logic  [FX_GROUPS-1:0][ACC_HALF_W-1:0]                 bid_low_q;
  logic  [FX_GROUPS-1:0][ACC_HALF_W-1:0]                 bid_high_q;
  logic  [FX_GROUPS-1:0]                                 bid_carry_q;
  logic  [FX_GROUPS-1:0][ACC_HALF_W-1:0]                 ask_low_q;
  logic  [FX_GROUPS-1:0][ACC_HALF_W-1:0]                 ask_high_q;
  logic  [FX_GROUPS-1:0]                                 ask_carry_q;
  logic  [FX_GROUPS-1:0][   PRICE_W-1:0]                 rate_bid_q;
  logic  [FX_GROUPS-1:0][   PRICE_W-1:0]                 rate_ask_q;
  logic  [    ACC_W-1:0]                                 cash_ext;
  logic  [    SLOTS-1:0][SLOT_CNT_W-1:0]                 slot_count_q;

  assign side       = side_q[MUL_STAGES-1];
  assign term_valid = side_valid_q[MUL_STAGES-1];
  assign side_next  = side_q[MUL_STAGES-2];
  assign cash_ext   = ACC_W'(cash);

  // Decode the term's group a cycle ahead, once for each side, to keep the decode and its load off the adders'
  // paths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bid_take_q <= '0;
      ask_take_q <= '0;
      fx_take_q  <= '0;
    end else begin
      bid_take_q <= '0;
      ask_take_q <= '0;
      fx_take_q  <= '0;
      if (side_valid_q[MUL_STAGES-2]) begin
        bid_take_q[side_next.group] <= side_next.kind == ENTRY_NORMAL;
        ask_take_q[side_next.group] <= side_next.kind == ENTRY_NORMAL;
        fx_take_q[side_next.group]  <= side_next.kind == ENTRY_FX;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summed_q <= '0;
    end else if (begin_run) begin
      summed_q <= '0;
    end else if (term_valid) begin
      summed_q <= summed_q + 1'b1;
    end
  end

  for (genvar group = 0; group < FX_GROUPS; group++) begin : g_group
    logic [     ACC_W-1:0] bid_addend;
    logic [     ACC_W-1:0] ask_addend;
    logic [  ACC_HALF_W:0] bid_low_sum;
    logic [  ACC_HALF_W:0] ask_low_sum;
    logic [     ACC_W-1:0] start_value;

    assign bid_addend  = bid_take_q[group] ? ACC_W'(bid_product) : '0;
    assign ask_addend  = ask_take_q[group] ? ACC_W'(ask_product) : '0;
    assign bid_low_sum = {1'b0, bid_low_q[group]} + {1'b0, bid_addend[ACC_HALF_W-1:0]};
    assign ask_low_sum = {1'b0, ask_low_q[group]} + {1'b0, ask_addend[ACC_HALF_W-1:0]};

    // Start the dollar group from the cash
    assign start_value = (group == DOLLAR_GROUP) ? cash_ext : '0;

    always_ff @(posedge clk) begin
      if (begin_run) begin
        bid_low_q[group]   <= start_value[ACC_HALF_W-1:0];
        bid_high_q[group]  <= start_value[ACC_W-1:ACC_HALF_W];
        bid_carry_q[group] <= 1'b0;
        ask_low_q[group]   <= start_value[ACC_HALF_W-1:0];
        ask_high_q[group]  <= start_value[ACC_W-1:ACC_HALF_W];
        ask_carry_q[group] <= 1'b0;
        rate_bid_q[group]  <= '0;
        rate_ask_q[group]  <= '0;
      end else begin
        bid_low_q[group]   <= bid_low_sum[ACC_HALF_W-1:0];
        bid_carry_q[group] <= bid_low_sum[ACC_HALF_W];
        bid_high_q[group]  <= bid_high_q[group] + bid_addend[ACC_W-1:ACC_HALF_W] + ACC_HALF_W'(bid_carry_q[group]);
        ask_low_q[group]   <= ask_low_sum[ACC_HALF_W-1:0];
        ask_carry_q[group] <= ask_low_sum[ACC_HALF_W];
        ask_high_q[group]  <= ask_high_q[group] + ask_addend[ACC_W-1:ACC_HALF_W] + ACC_HALF_W'(ask_carry_q[group]);
        // Take the group's rates from its FX leg
        if (fx_take_q[group]) begin
          rate_bid_q[group] <= side.bid;
          rate_ask_q[group] <= side.ask;
        end
      end
    end

    // Join the halves, and give the dollar group its fixed rate
    assign result.groups[group].nav_bid  = {bid_high_q[group], bid_low_q[group]};
    assign result.groups[group].nav_ask  = {ask_high_q[group], ask_low_q[group]};
    assign result.groups[group].rate_bid = (group == DOLLAR_GROUP) ? RATE_ONE : rate_bid_q[group];
    assign result.groups[group].rate_ask = (group == DOLLAR_GROUP) ? RATE_ONE : rate_ask_q[group];
  end

  always_ff @(posedge clk) begin
    if (begin_run) begin
      result.coverage       <= '0;
      result.bad_critical   <= '0;
      result.etf_scaled_bid <= '0;
      result.etf_scaled_ask <= '0;
      result.etf_raw_bid    <= '0;
      result.etf_raw_ask    <= '0;
    end else if (term_valid) begin
      result.coverage     <= result.coverage + COV_W'(side.coverage);
      result.bad_critical <= result.bad_critical + CRIT_W'(side.bad);
      if (side.kind == ENTRY_ETF) begin
        result.etf_scaled_bid <= SCALED_W'(bid_product);
        result.etf_scaled_ask <= SCALED_W'(ask_product);
        result.etf_raw_bid    <= side.bid;
        result.etf_raw_ask    <= side.ask;
      end
    end
  end

  // Count speculative reads per slot as they are answered. A slot's count restarts when the slot is released,
  // because reads of its earlier use are then void; the release arrives late enough that every read of that use
  // has been answered, and too early for any read of the slot's next use.
  logic [SLOTS-1:0][SLOT_CNT_W-1:0] slot_add;

  always_comb begin
    slot_add = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (leg_rsp_valid[slice] && leg_rsp[slice].speculative) begin
        slot_add[leg_rsp[slice].slot] = slot_add[leg_rsp[slice].slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || begin_run) begin
      slot_count_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_count_q[slot] <= slot_clear[slot] ? '0 : slot_count_q[slot] + slot_add[slot];
      end
    end
  end

  // Show a released slot's count as cleared in the cycle of its release
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign result.slot_count[slot] = slot_clear[slot] ? '0 : slot_count_q[slot];
  end

endmodule
