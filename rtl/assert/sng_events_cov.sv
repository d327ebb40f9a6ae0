// Counter event cover points

module sng_events_cov
  import sng_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [         LANES-1:0][EV_PARSE_COUNT-1:0] parse_events,
    input logic [         LANES-1:0][EV_TRACK_COUNT-1:0] track_events,
    input logic [        SLICES-1:0][EV_SLICE_COUNT-1:0] slice_events,
    input logic [  EV_OUT_COUNT-1:0]                     out_events,
    input logic [EV_SCRUB_COUNT-1:0]                     scrub_events
);

  // Parser drops and kills
  covergroup cg_parse_event with function sample (int unsigned lane, int unsigned reason);
    cp_lane: coverpoint lane {
      bins lane0 = {0}; bins lane1 = {1}; bins lane2 = {2}; bins lane3 = {3};
    }
    cp_reason: coverpoint reason {
      bins frame = {EV_PARSE_FRAME};
      bins record = {EV_PARSE_RECORD};
      bins drop_type = {EV_PARSE_DROP_TYPE};
      bins drop_filter = {EV_PARSE_DROP_FILTER};
      bins drop_ip_header = {EV_PARSE_DROP_IP_HEADER};
      bins drop_runt = {EV_PARSE_DROP_RUNT};
      bins drop_empty = {EV_PARSE_DROP_EMPTY};
      bins kill_length = {EV_PARSE_KILL_LENGTH};
      bins kill_trunc = {EV_PARSE_KILL_TRUNC};
      bins kill_maxlen = {EV_PARSE_KILL_MAXLEN};
      bins kill_udp_csum = {EV_PARSE_KILL_UDP_CSUM};
      bins kill_fcs = {EV_PARSE_KILL_FCS};
      bins kill_timeout = {EV_PARSE_KILL_TIMEOUT};
      bins kill_overflow = {EV_PARSE_KILL_OVERFLOW};
    }
  endgroup

  // Tracker outcomes
  covergroup cg_track_event with function sample (int unsigned lane, int unsigned reason);
    cp_lane: coverpoint lane {
      bins lane0 = {0}; bins lane1 = {1}; bins lane2 = {2}; bins lane3 = {3};
    }
    cp_reason: coverpoint reason {
      bins applied = {EV_TRACK_APPLIED};
      bins duplicate = {EV_TRACK_DUPLICATE};
      bins killed = {EV_TRACK_KILLED};
      bins bad_channel = {EV_TRACK_BAD_CHANNEL};
      bins bad_type = {EV_TRACK_BAD_TYPE};
      bins heartbeat = {EV_TRACK_HEARTBEAT};
      bins gap = {EV_TRACK_GAP};
    }
  endgroup

  // Lookup and leg state drops
  covergroup cg_slice_event with function sample (int unsigned slice, int unsigned reason);
    cp_slice: coverpoint slice {
      bins slice0 = {0}; bins slice1 = {1}; bins slice2 = {2}; bins slice3 = {3};
    }
    cp_reason: coverpoint reason {
      bins lookup_miss = {EV_SLICE_LOOKUP_MISS};
      bins insert_fail = {EV_SLICE_INSERT_FAIL};
      bins channel = {EV_SLICE_CHANNEL};
      bins suspect = {EV_SLICE_SUSPECT};
      bins zero = {EV_SLICE_ZERO};
      bins crossed = {EV_SLICE_CROSSED};
      bins band = {EV_SLICE_BAND};
      bins no_reference = {EV_SLICE_NO_REFERENCE};
      bins killed = {EV_SLICE_KILLED};
      bins stale = {EV_SLICE_STALE};
      bins undo = {EV_SLICE_UNDO};
    }
  endgroup

  // Output messages
  covergroup cg_out_event with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins trigger = {EV_OUT_TRIGGER};
      bins commit = {EV_OUT_COMMIT};
      bins kill = {EV_OUT_KILL};
      bins blocked = {EV_OUT_BLOCKED};
    }
  endgroup

  // Scrub pass outcomes
  covergroup cg_scrub_event with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins clean = {EV_SCRUB_PASS};
      bins corrected = {EV_SCRUB_CORRECT};
      bins retried = {EV_SCRUB_RETRY};
      bins swap = {EV_SCRUB_SWAP};
      bins out_of_order = {EV_SCRUB_ORDER};
    }
  endgroup

  cg_parse_event u_parse = new();
  cg_track_event u_track = new();
  cg_slice_event u_slice = new();
  cg_out_event   u_out = new();
  cg_scrub_event u_scrub = new();

  // Sample every raised event bit
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned reason = 0; reason < EV_PARSE_COUNT; reason++) begin
          if (parse_events[lane][reason]) u_parse.sample(lane, reason);
        end
        for (int unsigned reason = 0; reason < EV_TRACK_COUNT; reason++) begin
          if (track_events[lane][reason]) u_track.sample(lane, reason);
        end
      end
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        for (int unsigned reason = 0; reason < EV_SLICE_COUNT; reason++) begin
          if (slice_events[slice][reason]) u_slice.sample(slice, reason);
        end
      end
      for (int unsigned reason = 0; reason < EV_OUT_COUNT; reason++) begin
        if (out_events[reason]) u_out.sample(reason);
      end
      for (int unsigned reason = 0; reason < EV_SCRUB_COUNT; reason++) begin
        if (scrub_events[reason]) u_scrub.sample(reason);
      end
    end
  end

endmodule

bind sng_top sng_events_cov u_events_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .parse_events(parse_events),
    .track_events(track_events),
    .slice_events(slice_events),
    .out_events  (out_events),
    .scrub_events(scrub_events)
);
