// Basket scrubber and weight swap

module sng_scrubber
  import sng_pkg::*;
  import sng_scrub_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only the scrub and swap fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           sng_ctl_if.unit                           ctl,
           sng_bg_if.host                            bg       [ BANKS],
           sng_stream_if.src                         fix_out  [ BANKS],
           sng_leg_read_if.host                      leg      [SLICES],
           sng_wset_if.ctl                           wset,
           sng_host_if.unit                          host,
    output logic                [EV_SCRUB_COUNT-1:0] events,
    output logic                                     init_done
);

  localparam int unsigned WEIGHT_SETS = 2;
  localparam int unsigned SETS = SHADOW_EN ? WEIGHT_SETS : 1;
  localparam int unsigned ENTRY_W = $bits(scrub_entry_t);
  localparam int unsigned BASKET_WORD_W = $bits(scrub_basket_t);
  localparam int unsigned HOST_SET_BIT = BASKET_W;
  localparam int unsigned INTERVAL_W = 16;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_MARK,
    ST_BARRIER_FIRST,
    ST_BASKET,
    ST_BASKET_DATA,
    ST_UNTOUCH,
    ST_SUM,
    ST_BARRIER_SECOND,
    ST_REREAD,
    ST_DIFF_MERGE,
    ST_DIFF_LOW,
    ST_DIFF_HIGH,
    ST_DECIDE,
    ST_FIX
  } state_e;

  state_e                      state_q;
  logic      [   BASKET_W-1:0] basket_q;

  // Decode the host access
  host_req_t                   host_req;
  logic                        host_take;
  logic                        host_is_list;
  logic                        host_is_basket;
  logic      [            0:0] host_set;
  logic                        host_error;
  logic      [WEIGHT_SETS-1:0] host_list_use;
  logic      [WEIGHT_SETS-1:0] host_basket_use;
  logic                        host_write;

  assign host_req = host.req;
  assign host_take = host.req_valid && host.req_ready;
  assign host_is_list   = (host_req.table_sel == TBL_SCRUB_LIST0) || (host_req.table_sel == TBL_SCRUB_LIST1);
  assign host_is_basket = host_req.table_sel == TBL_SCRUB_BASKET;
  assign host_write = host_req.op == HOST_WRITE;

  always_comb begin
    host_set = '0;
    if (host_is_list) begin
      host_set = host_req.table_sel == TBL_SCRUB_LIST1;
    end else begin
      host_set = host_req.addr[HOST_SET_BIT];
    end
  end

  always_comb begin
    host_error = 1'b0;
    if (!(host_is_list || host_is_basket)) begin
      host_error = 1'b1;
    end
    if (!(host_req.op == HOST_READ || host_req.op == HOST_WRITE)) begin
      host_error = 1'b1;
    end
    if (host_is_list && host_req.addr >= HOST_ADDR_W'(SCRUB_ENTRIES)) begin
      host_error = 1'b1;
    end
    if (host_is_basket && host_req.addr[HOST_ADDR_W-1:HOST_SET_BIT+1] != '0) begin
      host_error = 1'b1;
    end
    if (32'(host_set) >= SETS) begin
      host_error = 1'b1;
    end
  end

  for (genvar set = 0; set < WEIGHT_SETS; set++) begin : g_host_use
    assign host_list_use[set] = host_take && !host_error && host_is_list && (32'(host_set) == set);
    assign host_basket_use[set] = host_take && !host_error && host_is_basket && (32'(host_set) == set);
  end

  // Clear the basket tables after reset
  logic [BASKET_W-1:0] sweep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q   <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == BASKET_W'(BASKETS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Recompute the basket
  logic                             dot_start;
  logic                             dot_list_valid;
  logic          [SCRUB_ADDR_W-1:0] dot_list_addr;
  logic                             dot_list_grant;
  scrub_entry_t                     dot_list_data;
  logic                             dot_done;
  scrub_sum_t                       sum;
  scrub_basket_t                    basket_word_q;
  logic          [             0:0] set_q;

  sng_scrub_dot u_dot (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (dot_start),
      .first        (basket_word_q.first),
      .count        (basket_word_q.count),
      .cash         (basket_word_q.cash),
      .list_rd_valid(dot_list_valid),
      .list_rd_addr (dot_list_addr),
      .list_rd_grant(dot_list_grant),
      .list_rd_data (dot_list_data),
      .leg          (leg),
      .done         (dot_done),
      .result       (sum)
  );

  // Share the weight-set memories, host first
  logic [WEIGHT_SETS-1:0][      ENTRY_W-1:0] list_rd_data;
  logic [WEIGHT_SETS-1:0][BASKET_WORD_W-1:0] basket_rd_data;
  logic                                      basket_read;
  logic                                      basket_grant;

  assign dot_list_grant = dot_list_valid && !host_list_use[set_q];
  assign basket_grant   = basket_read && !host_basket_use[set_q];

  // Read set 1 as zero when it is not built
  for (genvar set = SETS; set < WEIGHT_SETS; set++) begin : g_unbuilt
    assign list_rd_data[set]   = '0;
    assign basket_rd_data[set] = '0;
  end

  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic                     list_en;
    logic [ SCRUB_ADDR_W-1:0] list_addr;
    logic                     basket_en;
    logic                     basket_we;
    logic [     BASKET_W-1:0] basket_addr;
    logic [BASKET_WORD_W-1:0] basket_wr_data;

    assign list_en   = host_list_use[set] || (dot_list_grant && (32'(set_q) == set));
    assign list_addr = host_list_use[set] ? host_req.addr[SCRUB_ADDR_W-1:0] : dot_list_addr;

    sng_ram_1rw #(
        .DEPTH(SCRUB_ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_list (
        .clk    (clk),
        .en     (list_en),
        .we     (host_list_use[set] && host_write),
        .addr   (list_addr),
        .wr_data(host_req.wdata[ENTRY_W-1:0]),
        .rd_data(list_rd_data[set])
    );

    always_comb begin
      basket_en      = 1'b1;
      basket_we      = 1'b1;
      basket_addr    = sweep_q;
      basket_wr_data = '0;
      if (init_done) begin
        basket_en      = host_basket_use[set] || (basket_grant && (32'(set_q) == set));
        basket_we      = host_basket_use[set] && host_write;
        basket_addr    = host_basket_use[set] ? host_req.addr[BASKET_W-1:0] : basket_q;
        basket_wr_data = host_req.wdata[BASKET_WORD_W-1:0];
      end
    end

    sng_ram_1rw #(
        .DEPTH(BASKETS),
        .WIDTH(BASKET_WORD_W)
    ) u_basket (
        .clk    (clk),
        .en     (basket_en),
        .we     (basket_we),
        .addr   (basket_addr),
        .wr_data(basket_wr_data),
        .rd_data(basket_rd_data[set])
    );
  end

  assign dot_list_data = scrub_entry_t'(list_rd_data[set_q]);

  // Answer the host a cycle after the access
  typedef enum logic [1:0] {
    HOST_DATA_NONE,
    HOST_DATA_LIST,
    HOST_DATA_BASKET
  } host_data_e;

  host_data_e       host_data_q;
  logic       [0:0] host_data_set_q;
  logic             host_error_q;

  // Ports are gated by the reset itself, because the flops behind them clear only at its first edge
  assign host.req_ready = rst_n && init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host.rsp_valid <= 1'b0;
      host_data_q    <= HOST_DATA_NONE;
    end else begin
      host.rsp_valid <= host_take;
      host_data_q    <= HOST_DATA_NONE;
      if (host_take && !host_error && !host_write) begin
        host_data_q <= host_is_list ? HOST_DATA_LIST : HOST_DATA_BASKET;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_take) begin
      host_error_q    <= host_error;
      host_data_set_q <= host_set;
    end
  end

  always_comb begin
    host.rsp.error = host_error_q;
    host.rsp.rdata = '0;
    unique case (host_data_q)
      HOST_DATA_LIST:   host.rsp.rdata = HOST_DATA_W'(list_rd_data[host_data_set_q]);
      HOST_DATA_BASKET: host.rsp.rdata = HOST_DATA_W'(basket_rd_data[host_data_set_q]);
      default: begin
      end
    endcase
  end

  // Wait for the drain barrier
  // Every epoch that was not drained at the start is waited for, not only the current one, because an
  // older epoch can still hold a long walk. The current epoch is waited for even if its drained flag lags.
  logic [ EPOCHS-1:0] barrier_q;
  logic [EPOCH_W-1:0] barrier_epoch_q;
  logic               barrier_start;
  logic               barrier_clear;

  assign barrier_clear = barrier_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      barrier_q       <= '0;
      barrier_epoch_q <= '0;
    end else if (barrier_start) begin
      barrier_q       <= ~ctl.drained | (EPOCHS'(1) << ctl.epoch);
      barrier_epoch_q <= ctl.epoch;
    end else begin
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        // An older epoch that is current again was emptied before the advance into it
        if (ctl.drained[epoch] || ((ctl.epoch == EPOCH_W'(epoch)) && (barrier_epoch_q != EPOCH_W'(epoch)))) begin
          barrier_q[epoch] <= 1'b0;
        end
      end
    end
  end

  // Hold the basket sequence
  logic     [  BASKET_W-1:0] scrub_next_q;
  logic                      swapping_q;
  logic                      swap_active_q;
  logic     [   BASKETS-1:0] set_sel_q;
  logic     [INTERVAL_W-1:0] idle_q;
  logic                      bg_valid_q;
  bg_req_t                   bg_req_q;
  logic     [     BANKS-1:0] bg_ready;
  logic     [     BANKS-1:0] bg_rsp_valid;
  bg_rsp_t  [     BANKS-1:0] bg_rsp;
  logic                      bg_granted;
  logic                      bg_answer;
  // The rebuilding flag and the slot counts of an answer are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  bg_rsp_t                   answer;
  acc_row_t                  row_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      fix_valid_q;
  fix_t                      fix_q;
  logic     [     BANKS-1:0] fix_ready;
  logic                      fix_taken;
  logic     [     SLOTS-1:0] first_mask_q;
  logic                      spoiled_q;
  logic     [    BANK_W-1:0] bank_sel;

  assign bank_sel   = basket_bank(basket_q);
  assign bg_granted = bg_valid_q && bg_ready[bank_sel];
  assign bg_answer  = bg_rsp_valid[bank_sel];
  assign answer     = bg_rsp[bank_sel];
  assign fix_taken  = fix_valid_q && fix_ready[bank_sel];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bg[bank].req_valid  = rst_n && bg_valid_q && (bank_sel == BANK_W'(bank));
    assign bg[bank].req        = bg_req_q;
    assign bg_ready[bank]      = bg[bank].req_ready;
    assign bg_rsp_valid[bank]  = bg[bank].rsp_valid;
    assign bg_rsp[bank]        = bg[bank].rsp;
    assign fix_out[bank].valid = rst_n && fix_valid_q && (bank_sel == BANK_W'(bank));
    assign fix_out[bank].data  = fix_q;
    assign fix_ready[bank]     = fix_out[bank].ready;
  end

  // Form the differences against the bank
  // The 80-bit subtract takes two cycles, low half first, to keep each carry chain within one cycle.
  logic [     ACC_W-1:0] bid_merge_sum_q;
  logic [     ACC_W-1:0] bid_merge_carry_q;
  logic [     ACC_W-1:0] ask_merge_sum_q;
  logic [     ACC_W-1:0] ask_merge_carry_q;
  logic [  ACC_HALF_W:0] bid_low_q;
  logic [  ACC_HALF_W:0] ask_low_q;
  logic [ACC_HALF_W-1:0] bid_high_q;
  logic [ACC_HALF_W-1:0] ask_high_q;
  logic [     COV_W-1:0] coverage_diff_q;
  logic [    CRIT_W-1:0] critical_diff_q;
  logic                  etf_diff_q;
  logic [     ACC_W-1:0] bid_diff;
  logic [     ACC_W-1:0] ask_diff;
  logic                  mismatch;

  // Subtract a carry-save pair as two inverted addends plus two
  function automatic logic [2*ACC_W-1:0] negate_merge(input logic [ACC_W-1:0] value,
                                                      input logic [ACC_W-1:0] sum_in,
                                                      input logic [ACC_W-1:0] carry_in);
    logic [ACC_W-1:0] sum_out;
    logic [ACC_W-2:0] majority;
    sum_out = value ^ ~sum_in ^ ~carry_in;
    majority = (value[ACC_W-2:0] & ~sum_in[ACC_W-2:0]) | (value[ACC_W-2:0] & ~carry_in[ACC_W-2:0]) |
        (~sum_in[ACC_W-2:0] & ~carry_in[ACC_W-2:0]);
    return {sum_out, majority, 1'b1};
  endfunction

  always_ff @(posedge clk) begin
    unique case (state_q)
      ST_DIFF_MERGE: begin
        {bid_merge_sum_q, bid_merge_carry_q} <= negate_merge(
            sum.nav_bid, row_q.nav_bid_sum, row_q.nav_bid_carry
        );
        {ask_merge_sum_q, ask_merge_carry_q} <= negate_merge(
            sum.nav_ask, row_q.nav_ask_sum, row_q.nav_ask_carry
        );
        coverage_diff_q <= sum.coverage - row_q.coverage;
        critical_diff_q <= sum.bad_critical - row_q.bad_critical;
        etf_diff_q <= (sum.etf_scaled_bid != row_q.etf_scaled_bid) ||
            (sum.etf_scaled_ask != row_q.etf_scaled_ask) || (sum.etf_raw_bid != row_q.etf_raw_bid) ||
            (sum.etf_raw_ask != row_q.etf_raw_ask);
      end
      ST_DIFF_LOW: begin
        bid_low_q <= {1'b0, bid_merge_sum_q[ACC_HALF_W-1:0]} + {1'b0, bid_merge_carry_q[ACC_HALF_W-1:0]} + 1'b1;
        ask_low_q <= {1'b0, ask_merge_sum_q[ACC_HALF_W-1:0]} + {1'b0, ask_merge_carry_q[ACC_HALF_W-1:0]} + 1'b1;
      end
      ST_DIFF_HIGH: begin
        bid_high_q <= bid_merge_sum_q[ACC_W-1:ACC_HALF_W] + bid_merge_carry_q[ACC_W-1:ACC_HALF_W] +
            ACC_HALF_W'(bid_low_q[ACC_HALF_W]);
        ask_high_q <= ask_merge_sum_q[ACC_W-1:ACC_HALF_W] + ask_merge_carry_q[ACC_W-1:ACC_HALF_W] +
            ACC_HALF_W'(ask_low_q[ACC_HALF_W]);
      end
      default: begin
      end
    endcase
  end

  assign bid_diff = {bid_high_q, bid_low_q[ACC_HALF_W-1:0]};
  assign ask_diff = {ask_high_q, ask_low_q[ACC_HALF_W-1:0]};
  assign mismatch = (bid_diff != '0) || (ask_diff != '0) || (coverage_diff_q != '0) ||
      (critical_diff_q != '0) || etf_diff_q;

  // Step through one basket
  logic last_basket;
  logic interval_done;
  logic scrub_go;

  assign last_basket   = basket_q == BASKET_W'(BASKETS - 1);
  assign interval_done = idle_q >= cfg.scrub_interval;
  assign scrub_go      = init_done && cfg.scrub_enable && interval_done;
  assign dot_start     = (state_q == ST_UNTOUCH) && !bg_valid_q && bg_answer;
  assign basket_read   = state_q == ST_BASKET;

  always_comb begin
    barrier_start = 1'b0;
    if ((state_q == ST_MARK) && !bg_valid_q && bg_answer) begin
      barrier_start = 1'b1;
    end
    if ((state_q == ST_IDLE) && !swap_active_q && scrub_go) begin
      barrier_start = 1'b1;
    end
    if ((state_q == ST_SUM) && dot_done) begin
      barrier_start = 1'b1;
    end
    if ((state_q == ST_DECIDE) && swapping_q && spoiled_q) begin
      barrier_start = 1'b1;
    end
    if ((state_q == ST_FIX) && fix_taken && swapping_q && etf_diff_q) begin
      barrier_start = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      basket_q      <= '0;
      scrub_next_q  <= '0;
      swapping_q    <= 1'b0;
      swap_active_q <= 1'b0;
      set_sel_q     <= '0;
      idle_q        <= '0;
      bg_valid_q    <= 1'b0;
      fix_valid_q   <= 1'b0;
      events        <= '0;
    end else begin
      events <= '0;

      if (bg_granted) begin
        bg_valid_q <= 1'b0;
      end

      if (SHADOW_EN && cfg.swap_start && init_done) begin
        swap_active_q <= 1'b1;
      end

      if ((state_q == ST_IDLE) && !interval_done) begin
        idle_q <= idle_q + 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (swap_active_q) begin
            swapping_q          <= 1'b1;
            basket_q            <= '0;
            bg_valid_q          <= 1'b1;
            bg_req_q            <= '0;
            bg_req_q.op         <= BG_SET_REBUILD;
            bg_req_q.row        <= '0;
            bg_req_q.rebuilding <= 1'b1;
            state_q             <= ST_MARK;
          end else if (scrub_go) begin
            swapping_q <= 1'b0;
            basket_q   <= scrub_next_q;
            state_q    <= ST_BARRIER_FIRST;
          end
        end

        // Mark rebuilding, then move the basket to the other set
        ST_MARK: begin
          if (!bg_valid_q && bg_answer) begin
            set_sel_q[basket_q] <= !set_sel_q[basket_q];
            state_q             <= ST_BARRIER_FIRST;
          end
        end

        ST_BARRIER_FIRST: begin
          if (barrier_clear) begin
            state_q <= ST_BASKET;
          end
        end

        ST_BASKET: begin
          if (basket_grant) begin
            state_q <= ST_BASKET_DATA;
          end
        end

        // Clear the touched flag before any leg is read
        ST_BASKET_DATA: begin
          basket_word_q <= scrub_basket_t'(basket_rd_data[set_q]);
          bg_valid_q    <= 1'b1;
          bg_req_q      <= '0;
          bg_req_q.op   <= BG_READ_UNTOUCH;
          bg_req_q.row  <= basket_row(basket_q);
          state_q       <= ST_UNTOUCH;
        end

        ST_UNTOUCH: begin
          if (!bg_valid_q && bg_answer) begin
            first_mask_q <= answer.slot_mask;
            state_q      <= ST_SUM;
          end
        end

        ST_SUM: begin
          if (dot_done) begin
            state_q <= ST_BARRIER_SECOND;
          end
        end

        ST_BARRIER_SECOND: begin
          if (barrier_clear) begin
            bg_valid_q   <= 1'b1;
            bg_req_q     <= '0;
            bg_req_q.op  <= BG_READ;
            bg_req_q.row <= basket_row(basket_q);
            state_q      <= ST_REREAD;
          end
        end

        ST_REREAD: begin
          if (!bg_valid_q && bg_answer) begin
            row_q <= answer.row;
            spoiled_q <= answer.touched || (answer.slot_mask != '0) || (first_mask_q != '0) || sum.speculative;
            state_q <= ST_DIFF_MERGE;
          end
        end

        ST_DIFF_MERGE: begin
          state_q <= ST_DIFF_LOW;
        end

        ST_DIFF_LOW: begin
          state_q <= ST_DIFF_HIGH;
        end

        ST_DIFF_HIGH: begin
          state_q <= ST_DECIDE;
        end

        // Retry, pass or correct the basket
        ST_DECIDE: begin
          if (spoiled_q) begin
            events[EV_SCRUB_RETRY] <= 1'b1;
            if (swapping_q) begin
              state_q <= ST_BARRIER_FIRST;
            end else begin
              scrub_next_q <= basket_q + 1'b1;
              idle_q       <= '0;
              state_q      <= ST_IDLE;
            end
          end else if (mismatch || swapping_q) begin
            events[EV_SCRUB_CORRECT] <= mismatch && !swapping_q;
            fix_valid_q              <= 1'b1;
            fix_q.basket             <= basket_q;
            fix_q.d_nav_bid          <= bid_diff;
            fix_q.d_nav_ask          <= ask_diff;
            fix_q.d_coverage         <= coverage_diff_q;
            fix_q.d_bad_critical     <= critical_diff_q;
            fix_q.etf_write          <= etf_diff_q;
            fix_q.etf_scaled_bid     <= sum.etf_scaled_bid;
            fix_q.etf_scaled_ask     <= sum.etf_scaled_ask;
            fix_q.etf_raw_bid        <= sum.etf_raw_bid;
            fix_q.etf_raw_ask        <= sum.etf_raw_ask;
            fix_q.rebuild_clear      <= swapping_q && !etf_diff_q;
            state_q                  <= ST_FIX;
          end else begin
            events[EV_SCRUB_PASS] <= 1'b1;
            scrub_next_q          <= basket_q + 1'b1;
            idle_q                <= '0;
            state_q               <= ST_IDLE;
          end
        end

        // A rebuild that had to write the ETF fields is checked again, because a walk may have
        // reached the basket first and kept the bank from writing them
        ST_FIX: begin
          if (fix_taken) begin
            fix_valid_q <= 1'b0;
            if (!swapping_q) begin
              scrub_next_q <= basket_q + 1'b1;
              idle_q       <= '0;
              state_q      <= ST_IDLE;
            end else if (etf_diff_q) begin
              state_q <= ST_BARRIER_FIRST;
            end else if (last_basket) begin
              events[EV_SCRUB_SWAP] <= 1'b1;
              swap_active_q         <= 1'b0;
              swapping_q            <= 1'b0;
              idle_q                <= '0;
              state_q               <= ST_IDLE;
            end else begin
              basket_q            <= basket_q + 1'b1;
              bg_valid_q          <= 1'b1;
              bg_req_q            <= '0;
              bg_req_q.op         <= BG_SET_REBUILD;
              bg_req_q.row        <= basket_row(basket_q + 1'b1);
              bg_req_q.rebuilding <= 1'b1;
              state_q             <= ST_MARK;
            end
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign set_q = SHADOW_EN ? set_sel_q[basket_q] : 1'b0;

  // Drive the weight-set bits
  if (SHADOW_EN) begin : g_shadow
    assign wset.set_sel     = set_sel_q;
    assign wset.swap_active = swap_active_q;
  end else begin : g_single
    assign wset.set_sel     = '0;
    assign wset.swap_active = 1'b0;
  end

endmodule
