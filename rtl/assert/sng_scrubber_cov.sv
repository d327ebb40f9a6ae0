// Scrubber cover points

module sng_scrubber_cov
  import sng_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [EV_SCRUB_COUNT-1:0]      events,
    input logic                           hold,
    input logic [               1:0]      list_valid,
    input logic [               1:0][1:0] list_reader,
    input logic [               1:0]      list_corrected,
    input logic [               1:0]      list_bad,
    input logic [               1:0]      basket_valid,
    input logic [               1:0][1:0] basket_reader,
    input logic [               1:0]      basket_corrected,
    input logic [               1:0]      basket_bad,
    input logic                           writeback_dropped,
    input logic                           rebuild_pass
);

  // Outcome of each pass
  covergroup cg_scrub_outcome with function sample (int unsigned outcome);
    cp_outcome: coverpoint outcome {
      bins clean = {EV_SCRUB_PASS};
      bins corrected = {EV_SCRUB_CORRECT};
      bins retried = {EV_SCRUB_RETRY};
      bins swap = {EV_SCRUB_SWAP};
      bins out_of_order = {EV_SCRUB_ORDER};
      bins fx_list = {EV_SCRUB_FX_LIST};
    }
  endgroup

  cg_scrub_outcome u_outcome = new();

  // Sample every outcome raised
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned outcome = 0; outcome < EV_SCRUB_COUNT; outcome++) begin
        if (events[outcome]) begin
          u_outcome.sample(outcome);
        end
      end
    end
  end

  // Errors found, by reader, memory and class
  covergroup cg_scrub_ecc with function sample (int unsigned reader, int unsigned mem, int unsigned error);
    cp_reader: coverpoint reader {bins pass = {0}; bins patrol = {1}; bins host = {2};}
    cp_mem: coverpoint mem {bins list = {0}; bins basket = {1};}
    cp_error: coverpoint error {bins corrected = {0}; bins uncorrectable = {1};}
    x_reader_mem_error: cross cp_reader, cp_mem, cp_error;
  endgroup

  cg_scrub_ecc u_ecc = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int set = 0; set < 2; set++) begin
        if (list_valid[set] && (list_corrected[set] || list_bad[set])) begin
          u_ecc.sample(32'(list_reader[set]), 0, 32'(list_bad[set]));
        end
        if (basket_valid[set] && (basket_corrected[set] || basket_bad[set])) begin
          u_ecc.sample(32'(basket_reader[set]), 1, 32'(basket_bad[set]));
        end
      end
    end
  end

  // Patrol write-back dropped after a newer write
  c_writeback_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) writeback_dropped);

  // Rebuild outside a swap
  c_rebuild_pass :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild_pass);

  // Table command held over a check
  c_command_held :
  cover property (@(posedge clk) disable iff (!rst_n) hold ##1 !hold);

endmodule

bind sng_scrubber sng_scrubber_cov u_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .events           (events),
    .hold             (note.hold),
    .list_valid       ({u_tables.list_arrive[1].valid, u_tables.list_arrive[0].valid}),
    .list_reader      ({u_tables.list_arrive[1].reader, u_tables.list_arrive[0].reader}),
    .list_corrected   (u_tables.list_dec_corrected),
    .list_bad         (u_tables.list_dec_bad),
    .basket_valid     ({u_tables.basket_track_q[1].valid, u_tables.basket_track_q[0].valid}),
    .basket_reader    ({u_tables.basket_track_q[1].reader, u_tables.basket_track_q[0].reader}),
    .basket_corrected (u_tables.basket_dec_corrected),
    .basket_bad       (u_tables.basket_dec_bad),
    .writeback_dropped(u_patrol.patrol_writing && u_patrol.patrol_dirty_q),
    .rebuild_pass     (u_sequencer.fix_answer && (u_sequencer.fix_q.op == sng_pkg::FIX_CHECK) && !u_swap.swapping_q &&
                       u_sequencer.fix_done[u_sequencer.bank_sel].rebuild)
);
