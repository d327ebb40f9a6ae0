// Resolver lane for one bank

module sng_resolver_lane
  import sng_pkg::*;
  import sng_resolver_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trigger_enable,
    input logic                    inhibit,
    input slot_state_e [SLOTS-1:0] slot_state,
    input logic        [SLOTS-1:0] slot_release,

    // Evaluations from the bank
    input  logic  eval_valid,
    input  eval_t eval,
    output logic  eval_ready,

    // Configuration memory access
    input  logic                    sweeping,
    input  logic        [ROW_W-1:0] sweep_row,
    input  logic                    host_request,
    input  logic                    host_en,
    input  logic                    host_write,
    input  logic        [ROW_W-1:0] host_row,
    input  basket_cfg_t             host_wdata,
    output basket_cfg_t             cfg_rdata,
    output logic                    advance,

    // Trigger queue head towards the merge
    output logic                    head_valid,
    output trig_msg_t               head_msg,
    output logic      [EPOCH_W-1:0] head_epoch,
    input  logic                    head_take,

    // A trigger of this lane left the output stream
    input logic               sent,
    input logic [EPOCH_W-1:0] sent_epoch,

    output logic                     push,
    output trig_entry_t              push_entry,
    output logic                     queue_full,
    output logic        [       1:0] blocked_sides,
    output logic        [EPOCHS-1:0] busy
);

  localparam int unsigned MSG_COUNT_W = $clog2(2 * (TRIG_FIFO_DEPTH + 4) + 1);

  logic full;

  // Hold the lane while the trigger queue has no room for the evaluation in stage 4
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;

  assign advance = !(s4_valid && full);

  // Refuse an evaluation while the host asks for the port, whether or not the host gets it. The answer is the same,
  // because the host gets the port whenever the lane moves, and the ready then needs no path through the host's
  // grant, which waits for the advance.
  assign eval_ready = !sweeping && advance && !host_request;

  // Configuration memory, shared with the host
  logic                    cfg_en;
  logic                    cfg_write;
  logic        [ROW_W-1:0] cfg_addr;
  basket_cfg_t             cfg_wdata;

  always_comb begin
    cfg_en    = 1'b1;
    cfg_write = 1'b0;
    cfg_addr  = basket_row(eval.basket);
    cfg_wdata = host_wdata;
    if (sweeping) begin
      cfg_write = 1'b1;
      cfg_addr  = sweep_row;
      cfg_wdata = '0;
    end else if (host_en) begin
      cfg_write = host_write;
      cfg_addr  = host_row;
    end else begin
      cfg_en = eval_valid && eval_ready;
    end
  end

  sng_ram_1rw #(
      .DEPTH(BANK_ROWS),
      .WIDTH(BASKET_CFG_W)
  ) u_cfg (
      .clk    (clk),
      .en     (cfg_en),
      .we     (cfg_write),
      .addr   (cfg_addr),
      .wr_data(cfg_wdata),
      .rd_data(cfg_rdata)
  );

  // Stage 1: configuration arrives, margins start
  eval_t s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= eval_valid && eval_ready;
    end
  end

  // Drop a released slot from every mask in flight, as the bank drops it from its rows. A slot can be taken again
  // in the cycle of its release, and a stale bit would then block on the new frame.
  always_ff @(posedge clk) begin
    if (advance) begin
      s1              <= eval;
      s1.slot_mask    <= eval.slot_mask & ~slot_release;
      s1.slot_pending <= eval.slot_pending & ~slot_release;
    end else begin
      s1.slot_mask    <= s1.slot_mask & ~slot_release;
      s1.slot_pending <= s1.slot_pending & ~slot_release;
    end
  end

  logic gates_open;

  assign gates_open = cfg_rdata.enable && !s1.rebuilding && (s1.coverage >= cfg_rdata.coverage_threshold)
                    && (s1.bad_critical == '0);

  // Convert the group's values, ready in stage 3
  logic [PRODUCT_ROWS-1:0][MARGIN_W-1:0] rows_bid;
  logic [PRODUCT_ROWS-1:0][MARGIN_W-1:0] rows_ask;
  logic [      CONV_W-1:0]               product_bid;
  logic [      CONV_W-1:0]               product_ask;

  sng_resolver_convert u_convert_bid (
      .clk          (clk),
      .advance      (advance),
      .value_sum    (s1.values.bid_sum),
      .value_carry  (s1.values.bid_carry),
      .rate_positive(s1.values.rate_bid),
      .rate_negative(s1.values.rate_ask),
      .product_rows (rows_bid),
      .product      (product_bid)
  );

  sng_resolver_convert u_convert_ask (
      .clk          (clk),
      .advance      (advance),
      .value_sum    (s1.values.ask_sum),
      .value_carry  (s1.values.ask_carry),
      .rate_positive(s1.values.rate_ask),
      .rate_negative(s1.values.rate_bid),
      .product_rows (rows_ask),
      .product      (product_ask)
  );

  // Stages 2 to 4 carry the kind decoded into the flags that stage 4 reads
  typedef struct packed {
    logic                      tick;
    logic                      undo;
    logic [BASKET_W-1:0]       basket;
    logic [GROUP_W-1:0]        group;
    logic                      refresh_only;
    logic                      clear_groups;
    logic signed [PRICE_W-1:0] etf_raw_bid;
    logic signed [PRICE_W-1:0] etf_raw_ask;
    logic [SLOTS-1:0]          slot_mask;
    logic [SLOTS-1:0]          slot_pending;
    order_t                    order;
    logic                      gates_open;
  } stage_t;

  stage_t s2;
  stage_t s3;
  // The group and the cache flags are done with after stage 3
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   s4_buy_holds;
  logic   s4_sell_holds;

  // Product cache, read for the evaluation that enters stage 3 and written by the one that leaves it
  logic [FX_GROUPS-1:0][CONV_W-1:0] others_bid;
  logic [FX_GROUPS-1:0][CONV_W-1:0] others_ask;
  logic [ROW_W-1:0]                 s3_cache_row;

  assign s3_cache_row = basket_row(s3.basket);

  sng_resolver_cache u_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweeping    (sweeping),
      .sweep_row   (sweep_row),
      .read_row    (advance ? basket_row(s2.basket) : s3_cache_row),
      .row         (s3_cache_row),
      .group       (s3.group),
      .clear_groups(s3.clear_groups),
      .bid         (product_bid),
      .ask         (product_ask),
      .write       (s3_valid && advance),
      .others_bid  (others_bid),
      .others_ask  (others_ask)
  );

  // Margins over the other groups and the new product
  logic buy_holds;
  logic sell_holds;

  sng_resolver_margin #(
      .SELL(1'b0)
  ) u_buy (
      .clk         (clk),
      .advance     (advance),
      .etf_scaled  (s1.etf_scaled_ask),
      .threshold   (cfg_rdata.buy_threshold),
      .groups      (others_bid),
      .product_rows(rows_bid),
      .holds       (buy_holds)
  );

  sng_resolver_margin #(
      .SELL(1'b1)
  ) u_sell (
      .clk         (clk),
      .advance     (advance),
      .etf_scaled  (s1.etf_scaled_bid),
      .threshold   (cfg_rdata.sell_threshold),
      .groups      (others_ask),
      .product_rows(rows_ask),
      .holds       (sell_holds)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s2.tick         <= (s1.kind == UPD_TICK);
      s2.undo         <= (s1.kind == UPD_UNDO);
      s2.basket       <= s1.basket;
      s2.group        <= s1.group;
      s2.refresh_only <= s1.refresh_only;
      s2.clear_groups <= s1.clear_groups;
      s2.etf_raw_bid  <= s1.etf_raw_bid;
      s2.etf_raw_ask  <= s1.etf_raw_ask;
      s2.slot_mask    <= s1.slot_mask & ~slot_release;
      s2.slot_pending <= s1.slot_pending & ~slot_release;
      s2.order        <= s1.order;
      s2.gates_open   <= gates_open;
      s3              <= s2;
      s3.slot_mask    <= s2.slot_mask & ~slot_release;
      s3.slot_pending <= s2.slot_pending & ~slot_release;
      s4              <= s3;
      s4.slot_mask    <= s3.slot_mask & ~slot_release;
      s4.slot_pending <= s3.slot_pending & ~slot_release;
      s4_buy_holds    <= buy_holds;
      s4_sell_holds   <= sell_holds;
    end else begin
      s2.slot_mask    <= s2.slot_mask & ~slot_release;
      s2.slot_pending <= s2.slot_pending & ~slot_release;
      s3.slot_mask    <= s3.slot_mask & ~slot_release;
      s3.slot_pending <= s3.slot_pending & ~slot_release;
      s4.slot_mask    <= s4.slot_mask & ~slot_release;
      s4.slot_pending <= s4.slot_pending & ~slot_release;
    end
  end

  // Stage 4: purity, arming and the trigger decision. A refresh-only evaluation has updated the cache and stops
  // here.
  logic decide;

  assign decide = s4_valid && advance && !s4.refresh_only;

  logic [SLOTS-1:0] slot_spec;
  logic [SLOTS-1:0] slot_kill;
  logic [SLOTS-1:0] own_slot;
  logic             own_valid;
  logic             blocked;
  logic             rearm_blocked;
  logic             own_killed;
  logic [SLOTS-1:0] spec_slots;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_spec[slot] = (slot_state[slot] == SLOT_SPEC);
      slot_kill[slot] = (slot_state[slot] == SLOT_KILL);
    end
  end

  assign own_valid = s4.order.spec || s4.undo;
  assign own_slot = own_valid ? (SLOTS'(1) << s4.order.slot) : '0;

  // Other slots still speculative block, and so does a killed slot whose contributions are not all undone
  assign blocked = inhibit
                 || |(s4.slot_mask & ((slot_spec & ~own_slot) | (slot_kill & s4.slot_pending)))
                 || own_killed;

  // A speculative update whose own slot is already killed neither fires nor arms, unlike its undo
  assign own_killed = s4.order.spec && !s4.undo && slot_kill[s4.order.slot];

  // Stop re-arms for the inhibit and killed slots only
  assign rearm_blocked = inhibit || |(s4.slot_mask & slot_kill & s4.slot_pending) || own_killed;

  // Hang arm changes on every open slot of the mask
  assign spec_slots = s4.slot_mask & slot_spec;

  // Settle a provisional arm change once its slots commit or one of them is killed
  function automatic arm_t settle(arm_t value, logic [SLOTS-1:0] open, logic [SLOTS-1:0] killed);
    settle       = value;
    settle.slots = value.slots & open;
    if (|(value.slots & killed)) begin
      settle.armed = value.base;
      settle.slots = '0;
    end
  endfunction

  arm_t [BANK_ROWS-1:0][1:0] arm;
  arm_t [BANK_ROWS-1:0][1:0] arm_resolved;

  // Settle every row for the registers
  always_comb begin
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int side = 0; side < 2; side++) begin
        arm_resolved[row][side] = settle(arm[row][side], slot_spec, slot_kill);
      end
    end
  end

  logic [ROW_W-1:0] s4_row;
  arm_t [      1:0] row_arm;
  logic [      1:0] provisional;
  logic [      1:0] holds;
  logic [      1:0] armed;
  logic [      1:0] fire;
  logic [      1:0] would_fire;
  logic [      1:0] differs;
  logic [      1:0] rearm;
  arm_t [      1:0] arm_next;

  assign s4_row = basket_row(s4.basket);
  assign holds  = {s4_sell_holds, s4_buy_holds};

  // Pick the row from the registers before settling it. The slot states come late in the cycle, and settling
  // every row first put the row select between them and the fire decision.
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      row_arm[side]     = settle(arm[s4_row][side], slot_spec, slot_kill);
      provisional[side] = |row_arm[side].slots;
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      armed[side] = row_arm[side].armed;
      would_fire[side] = holds[side] && s4.gates_open && trigger_enable && armed[side] && s4.tick
                       && !s4.refresh_only;
      fire[side] = would_fire[side] && !blocked;

      // Leave a side alone while its change hangs on another slot set. A pending set lies inside the basket's
      // mask, so a set that differs is larger.
      differs[side] = provisional[side] && |(spec_slots & ~row_arm[side].slots);

      rearm[side] = !holds[side] && !armed[side] && !rearm_blocked && !differs[side];

      // Load the base without waiting for the fire decision. It is read only while slots are set, and merged
      // changes keep the value from before the first one.
      arm_next[side] = row_arm[side];
      if (!provisional[side]) begin
        arm_next[side].base = armed[side];
      end

      // Firing disarms and a false condition re-arms
      if (fire[side] || rearm[side]) begin
        arm_next[side].armed = !holds[side];
        arm_next[side].slots = spec_slots;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        for (int side = 0; side < 2; side++) begin
          arm[row][side] <= '{armed: 1'b1, base: 1'b1, slots: '0};
        end
      end
    end else begin
      arm <= arm_resolved;
      if (decide) begin
        arm[s4_row] <= arm_next;
      end
    end
  end

  // Queue the evaluation's triggers
  assign push                  = decide && |fire;
  assign push_entry.epoch      = s4.order.epoch;
  assign push_entry.tag        = s4.order.tag;
  assign push_entry.basket     = s4.basket;
  assign push_entry.buy        = fire[SIDE_BUY];
  assign push_entry.sell       = fire[SIDE_SELL];
  assign push_entry.buy_price  = s4.etf_raw_ask;
  assign push_entry.sell_price = s4.etf_raw_bid;
  assign blocked_sides         = (decide && blocked) ? would_fire : 2'b00;
  assign queue_full            = full;

  trig_entry_t                                   queue_head;
  trig_entry_t                                   head;
  logic                                          queue_head_valid;
  logic                                          pop_side;
  logic                                          pop_entry;
  logic                                          buy_sent_q;
  // The lane needs only the queue's full flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(TRIG_FIFO_DEPTH + 3)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pop_side  = head_take && head.buy && head.sell;
  assign pop_entry = head_take && !(head.buy && head.sell);

  sng_fifo #(
      .WIDTH     (TRIG_ENTRY_W),
      .DEPTH     (TRIG_FIFO_DEPTH),
      .RAM_BACKED(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .full     (full),
      .out_valid(queue_head_valid),
      .out_data (queue_head),
      .out_ready(pop_entry),
      .count    (queue_count)
  );

  // Send the buy side of a two-sided entry first, then clear it at the head so the sell side follows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buy_sent_q <= 1'b0;
    end else if (pop_entry) begin
      buy_sent_q <= 1'b0;
    end else if (pop_side) begin
      buy_sent_q <= 1'b1;
    end
  end

  always_comb begin
    head     = queue_head;
    head.buy = queue_head.buy && !buy_sent_q;
  end

  // Buy goes first when both sides fired
  assign head_valid        = queue_head_valid;
  assign head_epoch        = head.epoch;
  assign head_msg.kind     = MSG_TRIGGER;
  assign head_msg.tag      = head.tag;
  assign head_msg.basket   = head.basket;
  assign head_msg.side     = head.buy ? SIDE_BUY : SIDE_SELL;
  assign head_msg.reserved = '0;
  assign head_msg.price    = head.buy ? head.buy_price : head.sell_price;

  // Messages held per epoch until they leave the output stream
  logic [ EPOCHS-1:0][MSG_COUNT_W-1:0] held;
  logic [ EPOCHS-1:0][MSG_COUNT_W-1:0] held_q;
  logic [EPOCH_W-1:0]                  pushed_epoch;
  logic [        1:0]                  pushed_count;

  // Register the pushes apart and add them in the next cycle, because the fire decision comes late. Each epoch's
  // count is the sum of both registers, so it matches a single counter in every cycle.
  always_comb begin
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      held[epoch] = held_q[epoch] + ((pushed_epoch == EPOCH_W'(epoch)) ? MSG_COUNT_W'(pushed_count) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_epoch <= '0;
      pushed_count <= '0;
      held_q       <= '0;
    end else begin
      pushed_epoch <= push_entry.epoch;
      pushed_count <= push ? 2'(push_entry.buy) + 2'(push_entry.sell) : '0;
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        held_q[epoch] <= held[epoch]
                     - MSG_COUNT_W'(sent && (sent_epoch == EPOCH_W'(epoch)));
      end
    end
  end

  always_comb begin
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      busy[epoch] = (held[epoch] != '0)
                  || (s1_valid && (s1.order.epoch == EPOCH_W'(epoch)))
                  || (s2_valid && (s2.order.epoch == EPOCH_W'(epoch)))
                  || (s3_valid && (s3.order.epoch == EPOCH_W'(epoch)))
                  || (s4_valid && (s4.order.epoch == EPOCH_W'(epoch)));
    end
  end

endmodule
