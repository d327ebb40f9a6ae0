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

  // Hold the lane while the trigger queue has no room for the evaluation in stage 3
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;

  assign advance = !(s3_valid && full);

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

  logic buy_holds;
  logic sell_holds;

  sng_resolver_margin #(
      .SELL(1'b0)
  ) u_buy (
      .clk       (clk),
      .advance   (advance),
      .nav_sum   (s1.nav_bid_sum),
      .nav_carry (s1.nav_bid_carry),
      .etf_scaled(s1.etf_scaled_ask),
      .threshold (cfg_rdata.buy_threshold),
      .holds     (buy_holds)
  );

  sng_resolver_margin #(
      .SELL(1'b1)
  ) u_sell (
      .clk       (clk),
      .advance   (advance),
      .nav_sum   (s1.nav_ask_sum),
      .nav_carry (s1.nav_ask_carry),
      .etf_scaled(s1.etf_scaled_bid),
      .threshold (cfg_rdata.sell_threshold),
      .holds     (sell_holds)
  );

  // Stage 2: margins finish, with the kind decoded into the flags that stage 3 reads
  typedef struct packed {
    logic                      tick;
    logic                      undo;
    logic [BASKET_W-1:0]       basket;
    logic signed [PRICE_W-1:0] etf_raw_bid;
    logic signed [PRICE_W-1:0] etf_raw_ask;
    logic [SLOTS-1:0]          slot_mask;
    logic [SLOTS-1:0]          slot_pending;
    order_t                    order;
    logic                      gates_open;
  } stage_t;

  stage_t s2;
  stage_t s3;
  logic   s3_buy_holds;
  logic   s3_sell_holds;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s2.tick         <= (s1.kind == UPD_TICK);
      s2.undo         <= (s1.kind == UPD_UNDO);
      s2.basket       <= s1.basket;
      s2.etf_raw_bid  <= s1.etf_raw_bid;
      s2.etf_raw_ask  <= s1.etf_raw_ask;
      s2.slot_mask    <= s1.slot_mask & ~slot_release;
      s2.slot_pending <= s1.slot_pending & ~slot_release;
      s2.order        <= s1.order;
      s2.gates_open   <= gates_open;
      s3              <= s2;
      s3.slot_mask    <= s2.slot_mask & ~slot_release;
      s3.slot_pending <= s2.slot_pending & ~slot_release;
      s3_buy_holds    <= buy_holds;
      s3_sell_holds   <= sell_holds;
    end else begin
      s2.slot_mask    <= s2.slot_mask & ~slot_release;
      s2.slot_pending <= s2.slot_pending & ~slot_release;
      s3.slot_mask    <= s3.slot_mask & ~slot_release;
      s3.slot_pending <= s3.slot_pending & ~slot_release;
    end
  end

  // Stage 3: purity, arming and the trigger decision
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

  assign own_valid = s3.order.spec || s3.undo;
  assign own_slot = own_valid ? (SLOTS'(1) << s3.order.slot) : '0;

  // Other slots still speculative block, and so does a killed slot whose contributions are not all undone
  assign blocked = inhibit
                 || |(s3.slot_mask & ((slot_spec & ~own_slot) | (slot_kill & s3.slot_pending)))
                 || own_killed;

  // A speculative update whose own slot is already killed neither fires nor arms, unlike its undo
  assign own_killed = s3.order.spec && !s3.undo && slot_kill[s3.order.slot];

  // Stop re-arms for the inhibit and killed slots only
  assign rearm_blocked = inhibit || |(s3.slot_mask & slot_kill & s3.slot_pending) || own_killed;

  // Hang arm changes on every open slot of the mask
  assign spec_slots = s3.slot_mask & slot_spec;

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

  logic [ROW_W-1:0] s3_row;
  arm_t [      1:0] row_arm;
  logic [      1:0] provisional;
  logic [      1:0] holds;
  logic [      1:0] armed;
  logic [      1:0] fire;
  logic [      1:0] would_fire;
  logic [      1:0] differs;
  logic [      1:0] rearm;
  arm_t [      1:0] arm_next;

  assign s3_row = basket_row(s3.basket);
  assign holds  = {s3_sell_holds, s3_buy_holds};

  // Pick the row from the registers before settling it. The slot states come late in the cycle, and settling
  // every row first put the row select between them and the fire decision.
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      row_arm[side]     = settle(arm[s3_row][side], slot_spec, slot_kill);
      provisional[side] = |row_arm[side].slots;
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      armed[side] = row_arm[side].armed;
      would_fire[side] = holds[side] && s3.gates_open && trigger_enable && armed[side] && s3.tick;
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
      if (s3_valid && advance) begin
        arm[s3_row] <= arm_next;
      end
    end
  end

  // Queue the evaluation's triggers
  assign push                  = s3_valid && advance && |fire;
  assign push_entry.epoch      = s3.order.epoch;
  assign push_entry.tag        = s3.order.tag;
  assign push_entry.basket     = s3.basket;
  assign push_entry.buy        = fire[SIDE_BUY];
  assign push_entry.sell       = fire[SIDE_SELL];
  assign push_entry.buy_price  = s3.etf_raw_ask;
  assign push_entry.sell_price = s3.etf_raw_bid;
  assign blocked_sides         = (s3_valid && advance && blocked) ? would_fire : 2'b00;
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
                  || (s3_valid && (s3.order.epoch == EPOCH_W'(epoch)));
    end
  end

endmodule
