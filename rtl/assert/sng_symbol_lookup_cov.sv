// Symbol lookup event cover points

module sng_symbol_lookup_cov
  import sng_pkg::*;
  import sng_symbol_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [EV_SLICE_COUNT-1:0]                  events,
    input logic                                       look_check,
    input logic                                       engine_check,
    input logic                                       patrol_check,
    input logic [      SYM_WAYS-1:0]                  read_ways,
    input logic [      SYM_WAYS-1:0][SYM_SLOTS-1:0]   corrected,
    input logic [      SYM_WAYS-1:0][SYM_SLOTS-1:0]   bad,
    input logic                                       push,
    input logic                                       push_lost,
    input logic                                       hold,
    input logic                                       patrol_grant,
    input logic                                       patrol_force,
    input logic                                       writeback_write,
    input logic                                       writeback_drop
);

  typedef enum int unsigned {
    READER_LOOKUP,
    READER_ENGINE,
    READER_PATROL
  } reader_e;

  typedef enum int unsigned {
    FOUND_CORRECTED,
    FOUND_UNCORRECTABLE
  } found_e;

  logic [SYM_WAYS-1:0][SYM_SLOTS-1:0] seen_corrected;
  logic [SYM_WAYS-1:0][SYM_SLOTS-1:0] seen_bad;

  // Lookup misses and failed inserts
  covergroup cg_lookup_event with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins lookup_miss = {EV_SLICE_LOOKUP_MISS}; bins insert_fail = {EV_SLICE_INSERT_FAIL};
    }
  endgroup

  // Each reader finds each class of error
  covergroup cg_ecc_found with function sample (reader_e reader, found_e found);
    cp_reader: coverpoint reader {
      bins lookup = {READER_LOOKUP}; bins engine = {READER_ENGINE}; bins patrol = {READER_PATROL};
    }
    cp_found: coverpoint found {
      bins corrected = {FOUND_CORRECTED}; bins uncorrectable = {FOUND_UNCORRECTABLE};
    }
    cx_reader_found: cross cp_reader, cp_found;
  endgroup

  cg_lookup_event u_event = new();
  cg_ecc_found u_found = new();

  // Sample every raised event
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned reason = 0; reason < EV_SLICE_COUNT; reason++) begin
        if (events[reason]) begin
          u_event.sample(reason);
        end
      end
    end
  end

  // Sample the errors in the ways that the checking reader read
  always_comb begin
    for (int unsigned way = 0; way < SYM_WAYS; way++) begin
      seen_corrected[way] = read_ways[way] ? corrected[way] : '0;
      seen_bad[way] = read_ways[way] ? bad[way] : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (look_check && (seen_corrected != '0)) u_found.sample(READER_LOOKUP, FOUND_CORRECTED);
      if (look_check && (seen_bad != '0)) u_found.sample(READER_LOOKUP, FOUND_UNCORRECTABLE);
      if (engine_check && (seen_corrected != '0)) u_found.sample(READER_ENGINE, FOUND_CORRECTED);
      if (engine_check && (seen_bad != '0)) u_found.sample(READER_ENGINE, FOUND_UNCORRECTABLE);
      if (patrol_check && (seen_corrected != '0)) u_found.sample(READER_PATROL, FOUND_CORRECTED);
      if (patrol_check && (seen_bad != '0)) u_found.sample(READER_PATROL, FOUND_UNCORRECTABLE);
    end
  end

  // Records held for correction, and records passed on lost
  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) hold);

  c_lost_record :
  cover property (@(posedge clk) disable iff (!rst_n) push && push_lost);

  // Patrol reads in a forced slot, write-backs written and dropped
  c_patrol_forced :
  cover property (@(posedge clk) disable iff (!rst_n) patrol_grant && patrol_force);

  c_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) writeback_write);

  c_writeback_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) writeback_drop);

endmodule

bind sng_symbol_lookup sng_symbol_lookup_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .events         (events),
    .look_check     (look_check),
    .engine_check   (table_check),
    .patrol_check   (patrol_check_q),
    .read_ways      (read_ways_q),
    .corrected      (place_corrected),
    .bad            (place_bad),
    .push           (push),
    .push_lost      (push_data.lost),
    .hold           (fix_valid_q),
    .patrol_grant   (patrol_grant),
    .patrol_force   (patrol_force),
    .writeback_write(wb_write),
    .writeback_drop (wb_drop)
);
