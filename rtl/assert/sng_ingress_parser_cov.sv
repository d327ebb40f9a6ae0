// Parser event cover points

module sng_ingress_parser_cov
  import sng_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [EV_PARSE_COUNT-1:0] events
);

  // Frames, records, drops and kills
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

  cg_parse_event u_event = new();

  // Sample every raised event
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned reason = 0; reason < EV_PARSE_COUNT; reason++) begin
        if (events[reason]) begin
          u_event.sample(LANE, reason);
        end
      end
    end
  end

endmodule

bind sng_ingress_parser sng_ingress_parser_cov #(
    .LANE(LANE)
) u_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);
