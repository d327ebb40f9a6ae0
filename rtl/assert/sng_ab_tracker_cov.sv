// Tracker event cover points

module sng_ab_tracker_cov
  import sng_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [LANES-1:0][EV_TRACK_COUNT-1:0] lane_events,
    input logic                                 answer_valid,
    input logic                                 committed_top,
    input logic                                 speculative_top
);

  // Outcome of each lane head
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

  cg_track_event u_event = new();

  // Sample every raised event
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned reason = 0; reason < EV_TRACK_COUNT; reason++) begin
          if (lane_events[lane][reason]) begin
            u_event.sample(lane, reason);
          end
        end
      end
    end
  end

  // Channel words read past sequence number 0xFFFFFFFF, committed and still speculative
  cover property (@(posedge clk) disable iff (!rst_n) answer_valid && committed_top);
  cover property (@(posedge clk) disable iff (!rst_n) answer_valid && speculative_top && !committed_top);

endmodule

bind sng_ab_tracker sng_ab_tracker_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_events    (lane_events),
    .answer_valid   (rsp_valid_q),
    .committed_top  (rsp_q.rdata[CHAN_WORD_COMMITTED_TOP]),
    .speculative_top(rsp_q.rdata[CHAN_WORD_SPECULATIVE_TOP])
);
