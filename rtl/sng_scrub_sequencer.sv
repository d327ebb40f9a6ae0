// Scrub pass sequencer

module sng_scrub_sequencer
  import sng_pkg::*;
  import sng_scrub_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            init_done,
    input  logic                                            scrub_enable,
    input  logic                       [              15:0] scrub_interval,
           sng_ctl_if.unit                                  ctl,
           sng_fix_if.scrubber                              fix           [BANKS],
           sng_table_note_if.scrubber                       note,
           sng_scrub_read_if.sequencer                      read,
           sng_scrub_dot_if.sequencer                       dot,
           sng_scrub_swap_if.sequencer                      swap,
    output logic                                            pass_open,
    output logic                       [        PASS_W-1:0] pass,
    output logic                       [EV_SCRUB_COUNT-1:0] events
);

  localparam int unsigned HOST_SET_BIT = BASKET_W;
  localparam int unsigned INTERVAL_W = 16;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WORD,
    ST_WORD_DATA,
    ST_OPEN,
    ST_SEND,
    ST_WAIT,
    ST_SUM,
    ST_BARRIER,
    ST_SETTLE
  } state_e;

  state_e                       state_q;
  logic          [BASKET_W-1:0] basket_q;
  scrub_basket_t                basket_word_q;
  logic                         word_bad_q;
  logic          [         0:0] set_q;

  assign set_q       = swap.set;
  assign read.set    = set_q;
  assign read.basket = basket_q;
  assign dot.word    = basket_word_q;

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

  // Hold the pass
  logic      [  BASKET_W-1:0] scrub_next_q;
  logic      [INTERVAL_W-1:0] idle_q;
  logic      [    PASS_W-1:0] pass_q;
  logic                       pass_open_q;
  logic                       window_q;
  logic                       abort_q;
  logic                       retry_q;
  logic                       fix_valid_q;
  fix_t                       fix_q;
  logic      [     BANKS-1:0] fix_ready;
  logic      [     BANKS-1:0] fix_done_valid;
  fix_done_t [     BANKS-1:0] fix_done;
  logic                       fix_taken;
  logic                       fix_answer;
  logic      [    BANK_W-1:0] bank_sel;

  assign bank_sel   = basket_bank(basket_q);
  assign fix_taken  = fix_valid_q && fix_ready[bank_sel];
  assign fix_answer = fix_done_valid[bank_sel];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign fix[bank].req_valid  = rst_n && fix_valid_q && (bank_sel == BANK_W'(bank));
    assign fix[bank].req        = fix_q;
    assign fix_ready[bank]      = fix[bank].req_ready;
    assign fix_done_valid[bank] = fix[bank].done_valid;
    assign fix_done[bank]       = fix[bank].done;
  end

  assign pass_open = pass_open_q;
  assign pass      = pass_q;

  // Match table commands that can spoil the pass
  logic      [16:0] range_first;
  logic      [16:0] range_end;
  logic             note_hit_new;
  logic             note_hit_held;
  logic             check_sent;
  host_req_t        held_cmd_q;
  host_req_t        note_now;
  logic      [16:0] word_end;
  logic             hold_next;
  logic             hold_q;

  // A command's flip bits play no part in the verdict
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic spoils_pass(input host_req_t cmd, input logic [BASKET_W-1:0] basket, input logic [0:0] set,
                                       input logic [16:0] first, input logic [16:0] last);
    logic      written;
    logic      hit;
    list_row_t row;

    written = cmd.op == HOST_WRITE;
    row = list_row_t'(cmd.wdata[$bits(list_row_t)-1:0]);
    hit = 1'b0;
    unique case (cmd.table_sel)
      TBL_SCRUB_LIST0, TBL_SCRUB_LIST1: begin
        hit = written && ((cmd.table_sel == TBL_SCRUB_LIST1) == set[0]) && (17'(cmd.addr) >= first) &&
            (17'(cmd.addr) < last);
      end
      TBL_SCRUB_BASKET: begin
        hit = written && (cmd.addr[BASKET_W-1:0] == basket) && (cmd.addr[HOST_SET_BIT] == set[0]);
      end
      TBL_LIST0, TBL_LIST1: begin
        hit = written && ((row[0].basket == basket) || (row[1].basket == basket));
      end
      TBL_BASKET_INIT: begin
        hit = written && (cmd.addr[BASKET_W-1:0] == basket);
      end
      TBL_LEG_CONFIG, TBL_INDIRECT: begin
        hit = written;
      end
      TBL_SYMBOL: begin
        hit = written || (cmd.op == HOST_INSERT) || (cmd.op == HOST_DELETE);
      end
      default: begin
        hit = 1'b0;
      end
    endcase
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign range_first = 17'(basket_word_q.first);
  assign range_end = word_end;

  assign note_hit_new = note.cmd_valid && spoils_pass(note.cmd, basket_q, set_q, range_first, range_end);
  assign note_hit_held = note.busy && spoils_pass(held_cmd_q, basket_q, set_q, range_first, range_end);

  // Hold a spoiling command while the check is out
  // The check carries values read before the command, so the command waits until the bank has applied it. One
  // announced in the cycle the check is sent still aborts the pass. The verdict is registered and matched against
  // the stored word rather than the memory output, to keep the basket memory and the note inputs off the output.
  assign check_sent = ((state_q == ST_SEND) || (state_q == ST_WAIT)) && (fix_q.op == FIX_CHECK);
  assign note_now = note.cmd_valid ? note.cmd : held_cmd_q;
  assign word_end = 17'(basket_word_q.first) + 17'(basket_word_q.count);
  assign hold_next = check_sent && !fix_answer && (note.cmd_valid || note.busy) && spoils_pass(
      note_now, basket_q, set_q, range_first, word_end
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_next;
    end
  end

  assign note.hold = hold_q;

  always_ff @(posedge clk) begin
    if (note.cmd_valid) begin
      held_cmd_q <= note.cmd;
    end
  end

  // Step through one pass
  logic last_basket;
  logic interval_done;
  logic scrub_go;
  logic pass_end;
  logic pass_step;
  logic window_open;
  logic open_blocked;
  logic dot_stopped;

  // Keep why a pass ended without a check, other than for a spoiling command
  typedef enum logic [1:0] {
    END_ORDER,
    END_TABLE,
    END_LEG,
    END_FX_LIST
  } end_e;

  end_e end_q;

  assign last_basket = basket_q == BASKET_W'(BASKETS - 1);
  assign interval_done = idle_q >= scrub_interval;
  assign scrub_go = init_done && scrub_enable && interval_done;
  assign read.word_read = state_q == ST_WORD;
  assign window_open = state_q == ST_OPEN;
  assign open_blocked = note_hit_new || note_hit_held;
  assign dot.start = (state_q == ST_WAIT) && (fix_q.op == FIX_OPEN) && fix_answer && !abort_q && !word_bad_q;
  assign dot.stop = abort_q;
  assign dot_stopped = dot.order_error || dot.entry_error || dot.leg_error || dot.fx_error;
  assign barrier_start = ((state_q == ST_SUM) && dot.done && !abort_q && !dot_stopped) ||
      ((state_q == ST_WAIT) && (fix_q.op == FIX_ABORT) && fix_answer);

  assign pass_end = (state_q == ST_WAIT) && (fix_q.op != FIX_OPEN) && fix_answer;
  assign pass_step     = ((state_q == ST_WAIT) && (fix_q.op == FIX_CHECK) && fix_answer) ||
      ((state_q == ST_SETTLE) && barrier_clear && !retry_q);

  // Tell the swap where the passes are
  assign swap.run_swap = (state_q == ST_IDLE) && swap.active;
  assign swap.run_scrub = (state_q == ST_IDLE) && !swap.active && scrub_go;
  assign swap.opened = (state_q == ST_WAIT) && fix_answer && (fix_q.op == FIX_OPEN);
  assign swap.step = pass_step;
  assign swap.basket = basket_q;
  assign swap.next = scrub_next_q;

  // Close the window to table commands once the check is sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      if (window_open && !open_blocked) begin
        window_q <= 1'b1;
        abort_q  <= 1'b0;
      end else if (window_q && note_hit_new) begin
        abort_q <= 1'b1;
      end
      if ((state_q == ST_BARRIER) && barrier_clear) begin
        window_q <= 1'b0;
      end
      if (pass_end) begin
        window_q <= 1'b0;
        abort_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      basket_q     <= '0;
      scrub_next_q <= '0;
      idle_q       <= '0;
      pass_q       <= '0;
      pass_open_q  <= 1'b0;
      retry_q      <= 1'b0;
      fix_valid_q  <= 1'b0;
      word_bad_q   <= 1'b0;
      end_q        <= END_ORDER;
      events       <= '0;
    end else begin
      events <= '0;

      if (fix_taken) begin
        fix_valid_q <= 1'b0;
      end

      if ((state_q == ST_IDLE) && !interval_done) begin
        idle_q <= idle_q + 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (swap.active) begin
            basket_q <= '0;
            pass_q   <= pass_q + 1'b1;
            state_q  <= ST_WORD;
          end else if (scrub_go) begin
            basket_q <= scrub_next_q;
            pass_q   <= pass_q + 1'b1;
            state_q  <= ST_WORD;
          end
        end

        ST_WORD: begin
          if (read.word_grant) begin
            state_q <= ST_WORD_DATA;
          end
        end

        // Decode the basket word in a cycle of its own
        ST_WORD_DATA: begin
          basket_word_q <= read.word;
          word_bad_q    <= read.word_bad;
          state_q       <= ST_OPEN;
        end

        // Open the pass in the basket's bank, once no command that would spoil it is in progress. A swap opens it
        // even over a bad word, to move the basket to the new set and leave it rebuilding.
        ST_OPEN: begin
          if (open_blocked) begin
            state_q <= ST_WORD;
          end else begin
            fix_valid_q  <= 1'b1;
            fix_q        <= '0;
            fix_q.op     <= FIX_OPEN;
            fix_q.basket <= basket_q;
            fix_q.pass   <= pass_q;
            fix_q.swap   <= swap.swapping;
            state_q      <= ST_SEND;
          end
        end

        ST_SEND: begin
          if (fix_taken) begin
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (fix_answer) begin
            unique case (fix_q.op)
              FIX_OPEN: begin
                pass_open_q <= 1'b1;
                if (abort_q || word_bad_q) begin
                  fix_valid_q <= 1'b1;
                  fix_q.op    <= FIX_ABORT;
                  end_q       <= END_TABLE;
                  state_q     <= ST_SEND;
                end else begin
                  state_q <= ST_SUM;
                end
              end

              // Close the pass, and after an abort let its marked walks drain before the next pass
              default: begin
                pass_open_q <= 1'b0;
                retry_q     <= fix_q.op == FIX_ABORT && abort_q;
                if (fix_q.op == FIX_ABORT) begin
                  events[EV_SCRUB_RETRY]   <= abort_q || (end_q == END_LEG);
                  events[EV_SCRUB_ORDER]   <= !abort_q && (end_q == END_ORDER);
                  events[EV_SCRUB_FX_LIST] <= !abort_q && (end_q == END_FX_LIST);
                  state_q                <= ST_SETTLE;
                end else begin
                  // Count no outcome for a rebuild
                  if (!swap.swapping && !fix_done[bank_sel].rebuild) begin
                    events[EV_SCRUB_PASS]    <= !fix_done[bank_sel].mismatch;
                    events[EV_SCRUB_CORRECT] <= fix_done[bank_sel].mismatch;
                  end
                  state_q <= ST_IDLE;
                end
              end
            endcase
          end
        end

        // Retry the same basket, unless a swap waits for the scrub pass to end
        ST_SETTLE: begin
          if (barrier_clear) begin
            state_q <= ST_IDLE;
            if (retry_q && (swap.swapping || !swap.active)) begin
              pass_q  <= pass_q + 1'b1;
              state_q <= ST_WORD;
            end
          end
        end

        // End the pass early on a spoiling command, a bad list entry or leg word, or a list out of order or with
        // its FX entries wrong
        ST_SUM: begin
          if (dot.done) begin
            if (abort_q || dot_stopped) begin
              fix_valid_q <= 1'b1;
              fix_q.op    <= FIX_ABORT;
              if (dot.entry_error) begin
                end_q <= END_TABLE;
              end else if (dot.leg_error) begin
                end_q <= END_LEG;
              end else if (dot.order_error) begin
                end_q <= END_ORDER;
              end else begin
                end_q <= END_FX_LIST;
              end
              state_q     <= ST_SEND;
            end else begin
              state_q <= ST_BARRIER;
            end
          end
        end

        ST_BARRIER: begin
          if (abort_q || note_hit_new) begin
            fix_valid_q <= 1'b1;
            fix_q.op    <= FIX_ABORT;
            state_q     <= ST_SEND;
          end else if (barrier_clear) begin
            fix_valid_q          <= 1'b1;
            fix_q.op             <= FIX_CHECK;
            fix_q.groups         <= dot.result.groups;
            fix_q.coverage       <= dot.result.coverage;
            fix_q.bad_critical   <= dot.result.bad_critical;
            fix_q.etf_scaled_bid <= dot.result.etf_scaled_bid;
            fix_q.etf_scaled_ask <= dot.result.etf_scaled_ask;
            fix_q.etf_raw_bid    <= dot.result.etf_raw_bid;
            fix_q.etf_raw_ask    <= dot.result.etf_raw_ask;
            fix_q.slot_count     <= dot.result.slot_count;
            state_q              <= ST_SEND;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // Move on to the next basket once a pass has ended without a retry
      if (pass_step) begin
        if (!swap.swapping) begin
          scrub_next_q <= basket_q + 1'b1;
          idle_q       <= '0;
          state_q      <= ST_IDLE;
        end else if (last_basket) begin
          events[EV_SCRUB_SWAP] <= 1'b1;
          idle_q                <= '0;
          state_q               <= ST_IDLE;
        end else begin
          basket_q <= basket_q + 1'b1;
          pass_q   <= pass_q + 1'b1;
          state_q  <= ST_WORD;
        end
      end
    end
  end

endmodule
