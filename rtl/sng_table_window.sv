// Indirect table command window

module sng_table_window
  import sng_pkg::*;
  import sng_regs_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Register writes
    input logic                              cmd_write,
    input logic                              data_write,
    input logic [$clog2(TBL_DATA_WORDS)-1:0] data_index,
    input logic [            REG_DATA_W-1:0] write_data,
    input logic [            REG_STRB_W-1:0] write_strb,

    // Register reads
    output tbl_cmd_t                   cmd,
    output logic     [HOST_DATA_W-1:0] data,
    output logic                       busy,
    output logic                       error,
    output logic                       ignored,
    output logic                       timeout,
    output logic                       ecc_error,
    output logic                       done,

    // Error injection
    input  logic      inject_armed,
    input  table_e    inject_table,
    input  ecc_flip_t inject_flip,
    output logic      inject_used,

    // Unit table ports
    output logic      [HOST_PORTS-1:0] host_req_valid,
    output host_req_t                  host_req,
    input  logic      [HOST_PORTS-1:0] host_req_ready,
    input  logic      [HOST_PORTS-1:0] host_rsp_valid,
    input  host_rsp_t [HOST_PORTS-1:0] host_rsp,

    // Bank background port
    output logic                 bg_req_valid,
    output bg_req_t              bg_req,
    output logic    [BANK_W-1:0] bg_bank,
    input  logic                 bg_req_ready,
    input  logic                 bg_rsp_valid,
    input  bg_rsp_t              bg_rsp,

    // Commands seen by the scrubber
    output logic      note_valid,
    output host_req_t note_cmd,
    output logic      note_busy,
    input  logic      note_hold
);

  localparam int unsigned BG_SETTLE_CYCLES = 8;
  localparam int unsigned BG_SETTLE_W = $clog2(BG_SETTLE_CYCLES);
  localparam int unsigned BASKET_GROUP_LSB = BASKET_VIEW_LSB + BASKET_VIEW_W;

  typedef enum logic [2:0] {
    WINDOW_IDLE,
    WINDOW_ANNOUNCE,
    WINDOW_VERDICT,
    WINDOW_HOST_REQ,
    WINDOW_HOST_RSP,
    WINDOW_BG_REQ,
    WINDOW_BG_RSP,
    WINDOW_BG_SETTLE
  } window_state_e;

  typedef struct packed {
    logic                   legal;
    logic                   background;
    logic [HOST_PORT_W-1:0] port;
  } route_t;

  window_state_e                     state;
  tbl_cmd_t                          cmd_next;
  route_t                            route;
  logic          [  HOST_PORT_W-1:0] port;
  logic                              to_bank;
  logic                              accept;
  logic          [  TBL_TIMER_W-1:0] timer;
  logic                              timer_expired;
  logic                              timer_paused;
  logic          [  BG_SETTLE_W-1:0] settle;
  logic                              host_ready;
  logic                              host_taken;
  logic                              host_answer;
  logic          [   HOST_PORTS-1:0] answer_owed;
  logic                              bg_taken;
  logic                              bg_answer;
  logic                              bg_answer_owed;
  host_rsp_t                         host_answer_word;
  logic          [  HOST_DATA_W-1:0] view_word;
  logic          [BASKET_VIEW_W-1:0] view;
  logic          [     BASKET_W-1:0] basket;
  logic          [      GROUP_W-1:0] group;
  ecc_flip_t                         flip;
  list_entry_t   [              1:0] list_word;
  scrub_entry_t                      scrub_word;
  logic          [              2:0] entry_ok;
  logic                              entries_allowed;
  logic                              legal;
  logic                              unused;

  // Every symbol address is taken, which is right only while the place number fills the bits below the ignored ones
  if ((SYMBOL_PLACES != (1 << $clog2(SYMBOL_PLACES))) || ($clog2(SYMBOL_PLACES) > SYMBOL_BY_ID)) begin : g_symbol_check
    $error("SYMBOL_PLACES must be a power of two that fits below the search bit");
  end

  // Check the kind and group of one entry. Kind 3 is never stored, an FX entry binds a foreign group and the ETF
  // entry sits in the dollar group.
  function automatic logic entry_allowed(input entry_kind_e kind, input logic [GROUP_W-1:0] entry_group);
    unique case (kind)
      ENTRY_NORMAL: return 1'b1;
      ENTRY_ETF:    return entry_group == GROUP_W'(DOLLAR_GROUP);
      ENTRY_FX:     return entry_group != GROUP_W'(DOLLAR_GROUP);
      default:      return 1'b0;
    endcase
  endfunction

  // Route a command to its unit, or refuse it
  function automatic route_t route_command(input table_e table_sel, input host_op_e op,
                                           input logic [SLICE_W-1:0] slice,
                                           input logic [HOST_ADDR_W-1:0] addr);
    route_t                   result;
    logic                     read_or_write;
    logic   [HOST_PORT_W-1:0] slice_port;

    read_or_write = (op == HOST_READ) || (op == HOST_WRITE);
    slice_port = HOST_PORT_W'(slice);
    result = '{legal: 1'b0, background: 1'b0, port: '0};

    unique case (table_sel)
      // Bits 14:12 of a symbol address are ignored
      TBL_SYMBOL: begin
        result.port  = HOST_PORT_W'(HP_LOOKUP) + slice_port;
        result.legal = 1'b1;
      end
      TBL_LEG_CONFIG, TBL_LEG_STATE, TBL_LEG_BASIS: begin
        result.port  = HOST_PORT_W'(HP_LEG) + slice_port;
        result.legal = read_or_write && (32'(addr) < LEGS_PER_SLICE);
      end
      TBL_LIST0, TBL_LIST1: begin
        result.port = HOST_PORT_W'(HP_FANOUT) + slice_port;
        result.legal = read_or_write && (32'(addr) < LIST_ROWS)
            && (SHADOW_EN || (table_sel == TBL_LIST0));
      end
      TBL_BASKET: begin
        result.port  = HOST_PORT_W'(HP_RESOLVER);
        result.legal = read_or_write && (32'(addr) < BASKETS);
      end
      TBL_BASKET_INIT: begin
        result.background = 1'b1;
        result.legal = ((op == HOST_READ) && (32'(addr) < BASKETS * BASKET_VIEWS * FX_GROUPS))
            || ((op == HOST_WRITE) && (32'(addr) < BASKETS));
      end
      TBL_SCRUB_LIST0, TBL_SCRUB_LIST1: begin
        result.port = HOST_PORT_W'(HP_SCRUB);
        result.legal = read_or_write && (32'(addr) < SCRUB_ENTRIES)
            && (SHADOW_EN || (table_sel == TBL_SCRUB_LIST0));
      end
      TBL_SCRUB_BASKET: begin
        result.port  = HOST_PORT_W'(HP_SCRUB);
        result.legal = read_or_write && (32'(addr) < (SHADOW_EN ? SCRUB_BASKET_ROWS : BASKETS));
      end
      TBL_INDIRECT: begin
        result.port  = HOST_PORT_W'(HP_TRACKER);
        result.legal = read_or_write && (32'(addr) < INDIRECT_ENTRIES);
      end
      TBL_CHANNEL: begin
        result.port  = HOST_PORT_W'(HP_TRACKER);
        result.legal = read_or_write && (32'(addr) < GCHANNELS);
      end
      default: begin
        result.legal = 1'b0;
      end
    endcase
    return result;
  endfunction

  // Merge the byte strobes into the command
  always_comb begin
    cmd_next = cmd;
    for (int unsigned byte_index = 0; byte_index < REG_STRB_W; byte_index++) begin
      if (write_strb[byte_index]) begin
        cmd_next[byte_index*8+:8] = write_data[byte_index*8+:8];
      end
    end
  end

  assign route = route_command(cmd_next.table_sel, cmd_next.op, cmd_next.slice, cmd_next.addr);

  // Check the entries that a list or scrub list write would store
  assign list_word  = data[2*LIST_ENTRY_W-1:0];
  assign scrub_word = data[SCRUB_ENTRY_W-1:0];
  assign entry_ok   = {
    entry_allowed(scrub_word.kind, scrub_word.group),
    entry_allowed(list_word[1].kind, list_word[1].group),
    entry_allowed(list_word[0].kind, list_word[0].group)
  };
  assign unused = ^{list_word, scrub_word};

  always_comb begin
    entries_allowed = 1'b1;
    if (cmd_next.op == HOST_WRITE) begin
      unique case (cmd_next.table_sel)
        TBL_LIST0, TBL_LIST1:             entries_allowed = entry_ok[1:0] == 2'b11;
        TBL_SCRUB_LIST0, TBL_SCRUB_LIST1: entries_allowed = entry_ok[2];
        default:                          entries_allowed = 1'b1;
      endcase
    end
  end

  // Refuse a forbidden entry in the window itself, as a command past the end of its table is refused
  assign legal = route.legal && entries_allowed;
  assign busy = !init_done || (state != WINDOW_IDLE);
  assign accept = cmd_write && !busy;

  // Take an armed injection with the next write, insert or delete to its table
  assign inject_used = accept && legal && inject_armed && (cmd_next.op != HOST_READ)
      && (cmd_next.table_sel == inject_table);
  assign timer_expired = (timer == TBL_TIMER_W'(TBL_TIMEOUT_CYCLES - 1));

  // Command and data registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd     <= '0;
      data    <= '0;
      port    <= '0;
      to_bank <= 1'b0;
      flip    <= '0;
    end else begin
      if (accept) begin
        cmd     <= cmd_next;
        port    <= route.port;
        to_bank <= route.background;
        flip    <= inject_used ? inject_flip : '0;
      end

      if (data_write && !busy) begin
        for (int unsigned word = 0; word < TBL_DATA_WORDS; word++) begin
          for (int unsigned byte_index = 0; byte_index < REG_STRB_W; byte_index++) begin
            if ((data_index == $bits(data_index)'(word)) && write_strb[byte_index]) begin
              data[word*REG_DATA_W+byte_index*8+:8] <= write_data[byte_index*8+:8];
            end
          end
        end
      end else if (host_answer && (cmd.op != HOST_WRITE)) begin
        data <= host_answer_word.rdata;
      end else if (bg_answer) begin
        data <= view_word;
      end
    end
  end

  // Command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= WINDOW_IDLE;
      error     <= 1'b0;
      ignored   <= 1'b0;
      timeout   <= 1'b0;
      ecc_error <= 1'b0;
      done      <= 1'b0;
      timer     <= '0;
      settle  <= '0;
    end else begin
      done <= 1'b0;
      if ((state != WINDOW_IDLE) && !timer_paused) begin
        timer <= timer + 1'b1;
      end

      if (cmd_write && busy) begin
        ignored <= 1'b1;
      end

      unique case (state)
        WINDOW_IDLE: begin
          if (accept) begin
            error     <= !legal;
            ignored   <= 1'b0;
            timeout   <= 1'b0;
            ecc_error <= 1'b0;
            timer     <= '0;
            done    <= !legal;
            if (legal) begin
              state <= WINDOW_ANNOUNCE;
            end
          end
        end
        WINDOW_ANNOUNCE: begin
          state <= WINDOW_VERDICT;
        end
        WINDOW_VERDICT: begin
          if (!note_hold) begin
            state <= to_bank ? WINDOW_BG_REQ : WINDOW_HOST_REQ;
          end
        end
        WINDOW_HOST_REQ, WINDOW_HOST_RSP: begin
          if (host_answer) begin
            error     <= host_answer_word.error;
            ecc_error <= host_answer_word.ecc_error;
            done      <= 1'b1;
            state <= WINDOW_IDLE;
          end else if (host_ready) begin
            state <= WINDOW_HOST_RSP;
          end
        end
        WINDOW_BG_REQ, WINDOW_BG_RSP: begin
          if (bg_answer) begin
            done  <= 1'b1;
            state <= WINDOW_IDLE;
          end else if (bg_taken) begin
            settle <= '0;
            state  <= (cmd.op == HOST_READ) ? WINDOW_BG_RSP : WINDOW_BG_SETTLE;
          end
        end
        // Let a bank answer an init unseen, so that the answer is never taken for a later read
        WINDOW_BG_SETTLE: begin
          settle <= settle + 1'b1;
          if (settle == BG_SETTLE_W'(BG_SETTLE_CYCLES - 1)) begin
            done  <= 1'b1;
            state <= WINDOW_IDLE;
          end
        end
        default: begin
          state <= WINDOW_IDLE;
        end
      endcase

      // Withdraw an unanswered request so that a missing unit cannot hang the window
      if (timer_expired && (state != WINDOW_IDLE) && (state != WINDOW_BG_SETTLE)) begin
        error   <= 1'b1;
        timeout <= 1'b1;
        done    <= 1'b1;
        state   <= WINDOW_IDLE;
      end
    end
  end

  // Leave the fixed announce and verdict cycles off the timer, so that a request stands the full limit. The cycles
  // of a scrub hold still count toward it.
  assign timer_paused = (state == WINDOW_ANNOUNCE) || ((state == WINDOW_VERDICT) && !note_hold);

  // Unit ports
  always_comb begin
    host_ready = 1'b0;
    host_answer = 1'b0;
    host_answer_word = '0;
    for (int unsigned index = 0; index < HOST_PORTS; index++) begin
      host_req_valid[index] = (state == WINDOW_HOST_REQ) && (port == HOST_PORT_W'(index)) && !answer_owed[index];
      if (port == HOST_PORT_W'(index)) begin
        host_ready = host_req_valid[index] && host_req_ready[index];
        host_answer = ((state == WINDOW_HOST_RSP) || host_ready) && host_rsp_valid[index];
        host_answer_word = host_rsp[index];
      end
    end
  end

  assign host_taken = (state == WINDOW_HOST_RSP) || host_ready;

  // Keep a port quiet while it owes the answer to a request withdrawn at the time limit. A unit that has taken a
  // request answers it however late (a basis write that waits for its leg, say), so its next request is held back
  // until that answer has come and been dropped, and the late answer is never taken for the next request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_owed    <= '0;
      bg_answer_owed <= 1'b0;
    end else begin
      answer_owed <= answer_owed & ~host_rsp_valid;
      if (bg_rsp_valid) begin
        bg_answer_owed <= 1'b0;
      end

      if (timer_expired && host_taken && !host_answer) begin
        for (int unsigned index = 0; index < HOST_PORTS; index++) begin
          if (port == HOST_PORT_W'(index)) begin
            answer_owed[index] <= 1'b1;
          end
        end
      end
      if (timer_expired && (cmd.op == HOST_READ) && !bg_answer
          && ((state == WINDOW_BG_RSP) || bg_taken)) begin
        bg_answer_owed <= 1'b1;
      end
    end
  end

  assign host_req = '{op: cmd.op, table_sel: cmd.table_sel, addr: cmd.addr, wdata: data, flip: flip};

  // Announce every started command a cycle after it is taken, once the registers hold it
  // The scrubber's verdict on it arrives a cycle later, and the command waits in WINDOW_VERDICT while it is held.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_valid <= 1'b0;
    end else begin
      note_valid <= accept && legal;
    end
  end

  assign note_cmd = host_req;
  assign note_busy = state != WINDOW_IDLE;

  // Bank background port
  assign basket = cmd.addr[BASKET_W-1:0];
  assign view = cmd.addr[BASKET_VIEW_LSB+:BASKET_VIEW_W];
  assign group = cmd.addr[BASKET_GROUP_LSB+:GROUP_W];
  assign bg_req_valid = (state == WINDOW_BG_REQ) && !bg_answer_owed;
  assign bg_taken = bg_req_valid && bg_req_ready;
  assign bg_answer = (cmd.op == HOST_READ) && bg_rsp_valid && ((state == WINDOW_BG_RSP) || bg_taken);
  assign bg_bank = basket_bank(basket);
  assign bg_req = '{
          op: (cmd.op == HOST_READ) ? BG_READ : BG_INIT,
          row: basket_row(basket),
          group: group,
          cash: data[INIT_CASH_LSB+:CASH_W],
          bad_critical: data[INIT_BAD_CRITICAL_LSB+:CRIT_W],
          rebuilding: data[INIT_REBUILDING]
      };

  // Views of a basket row and one of its groups
  always_comb begin
    unique case (view)
      2'd0: view_word = HOST_DATA_W'({bg_rsp.group.bid_carry, bg_rsp.group.bid_sum});
      2'd1: view_word = HOST_DATA_W'({bg_rsp.group.ask_carry, bg_rsp.group.ask_sum});
      2'd2: begin
        view_word = {
          bg_rsp.row.bad_critical,
          bg_rsp.row.coverage,
          bg_rsp.row.etf_scaled_ask,
          bg_rsp.row.etf_scaled_bid
        };
      end
      default: begin
        view_word = HOST_DATA_W'({
          bg_rsp.group.rate_ask,
          bg_rsp.group.rate_bid,
          6'b0,
          bg_rsp.rebuilding,
          1'b0,
          bg_rsp.slot_mask,
          bg_rsp.row.slot_count,
          bg_rsp.row.etf_raw_ask,
          bg_rsp.row.etf_raw_bid
        });
      end
    endcase
  end

endmodule
