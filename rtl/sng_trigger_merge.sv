// Trigger and verdict merge

module sng_trigger_merge
  import sng_pkg::*;
#(
    parameter int unsigned LANES_IN = BANKS
) (
    input logic clk,
    input logic rst_n,

    input  logic      [LANES_IN-1:0]              lane_valid,
    input  trig_msg_t [LANES_IN-1:0]              lane_msg,
    input  logic      [LANES_IN-1:0][EPOCH_W-1:0] lane_epoch,
    output logic      [LANES_IN-1:0]              lane_take,

    input  logic      verdict_valid,
    input  trig_msg_t verdict_msg,
    output logic      verdict_take,

    output logic [TRIG_W-1:0] m_trig_tdata,
    output logic              m_trig_tvalid,
    input  logic              m_trig_tready,

    output logic                             sent,
    output trig_msg_t                        sent_msg,
    output logic                             sent_trigger,
    output logic      [$clog2(LANES_IN)-1:0] sent_lane,
    output logic      [         EPOCH_W-1:0] sent_epoch
);

  localparam int unsigned REQUESTERS = LANES_IN + 1;
  localparam int unsigned REQ_W = $clog2(REQUESTERS);
  localparam int unsigned LANE_SEL_W = $clog2(LANES_IN);

  logic [REQUESTERS-1:0] request;
  logic [REQUESTERS-1:0] grant;
  logic [     REQ_W-1:0] grant_index;
  logic [     REQ_W-1:0] pointer;
  logic                  load;
  logic                  out_valid_q;

  assign request = {verdict_valid, lane_valid};

  // Output register takes a message whenever it is empty or being emptied
  assign load = !out_valid_q || m_trig_tready;

  // Round-robin from the pointer: first request at or above it, else the first overall
  logic [REQUESTERS-1:0] upper;
  logic                  upper_found;
  logic                  any_found;
  logic [     REQ_W-1:0] upper_index;
  logic [     REQ_W-1:0] any_index;

  for (genvar index = 0; index < REQUESTERS; index++) begin : g_upper
    assign upper[index] = request[index] && (REQ_W'(index) >= pointer);
  end

  always_comb begin
    upper_found = 1'b0;
    any_found   = 1'b0;
    upper_index = '0;
    any_index   = '0;
    for (int index = REQUESTERS - 1; index >= 0; index--) begin
      if (upper[index]) begin
        upper_found = 1'b1;
        upper_index = REQ_W'(index);
      end
      if (request[index]) begin
        any_found = 1'b1;
        any_index = REQ_W'(index);
      end
    end
  end

  assign grant_index  = upper_found ? upper_index : any_index;
  assign grant        = (any_found && load) ? (REQUESTERS'(1) << grant_index) : '0;

  assign lane_take    = grant[LANES_IN-1:0];
  assign verdict_take = grant[LANES_IN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (|grant) begin
      pointer <= (grant_index == REQ_W'(REQUESTERS - 1)) ? '0 : grant_index + 1'b1;
    end
  end

  // Output register
  trig_msg_t                  out_msg;
  logic                       out_trigger;
  logic      [LANE_SEL_W-1:0] out_lane;
  logic      [   EPOCH_W-1:0] out_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk) begin
    if (load && |grant) begin
      out_trigger <= !verdict_take;
      out_lane    <= LANE_SEL_W'(grant_index);
      out_msg     <= verdict_take ? verdict_msg : lane_msg[grant_index[LANE_SEL_W-1:0]];
      out_epoch   <= lane_epoch[grant_index[LANE_SEL_W-1:0]];
    end
  end

  // Hold tvalid low from the first cycle of a reset, so that no message leaves a block in reset
  assign m_trig_tvalid = rst_n && out_valid_q;
  assign m_trig_tdata  = out_msg;

  // A message leaves the stream
  assign sent         = m_trig_tvalid && m_trig_tready;
  assign sent_msg     = out_msg;
  assign sent_trigger = out_trigger;
  assign sent_lane    = out_lane;
  assign sent_epoch   = out_epoch;

endmodule
