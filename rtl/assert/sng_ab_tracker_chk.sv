// Sequencer checks

module sng_ab_tracker_chk
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned VENUE = 0
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic        [LANES_PER_VENUE-1:0]                    head_valid,
    input logic        [LANES_PER_VENUE-1:0]                    head_ready,
    input lane_rec_t   [LANES_PER_VENUE-1:0]                    head,
    input logic        [LANES_PER_VENUE-1:0]                    verdict_valid,
    input verdict_t    [LANES_PER_VENUE-1:0]                    verdict,
    input logic                                                 fwd_valid,
    input logic                                                 fwd_ready,
    input slice_rec_t                                           fwd,
    input logic                                                 take,
    input logic                                                 offer_valid,
    input chan_state_t [       CHANNELS-1:0]                    chan_q,
    input logic        [LANES_PER_VENUE-1:0][VERDICT_TABLE-1:0] known_q,
    input logic        [LANES_PER_VENUE-1:0]                    grant
);

  localparam int unsigned LPV = LANES_PER_VENUE;

  logic [LPV-1:0]              seen_verdict_q;
  logic [LPV-1:0][FRAME_W-1:0] last_verdict_q;

  // Lane heads hold still while they wait
  for (genvar x = 0; x < LPV; x++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[x] && !head_ready[x] |=> head_valid[x] && $stable(
        head[x]
    ))
    else $error("lane %0d head changed while waiting", VENUE * LPV + x);

    assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid[x] |-> verdict[x].lane == LANE_W'(VENUE * LPV + x))
    else $error("verdict on lane %0d names another lane", VENUE * LPV + x);

    // Verdicts of a lane arrive in frame order
    assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid[x] && seen_verdict_q[x] |-> verdict[x].frame == last_verdict_q[x] + 1'b1)
    else $error("verdict out of frame order on lane %0d", VENUE * LPV + x);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_verdict_q <= '0;
      last_verdict_q <= '0;
    end else begin
      for (int x = 0; x < LPV; x++) begin
        if (verdict_valid[x]) begin
          seen_verdict_q[x] <= 1'b1;
          last_verdict_q[x] <= verdict[x].frame;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("two lanes granted at once");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> offer_valid)
  else $error("slot taken without an offer");

  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_valid && !fwd_ready |=> fwd_valid && $stable(
      fwd
  ))
  else $error("forwarded record changed under backpressure");

  // Channel invariants
  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    assert property (@(posedge clk) disable iff (!rst_n)
      chan_q[c].synced |-> chan_q[c].committed <= chan_q[c].speculative)
    else $error("channel %0d: C above S", c);

    assert property (@(posedge clk) disable iff (!rst_n)
      !chan_q[c].owned |-> chan_q[c].committed == chan_q[c].speculative)
    else $error("channel %0d: unowned with S != C", c);

    assert property (@(posedge clk) disable iff (!rst_n) !chan_q[c].synced |-> !chan_q[c].owned)
    else $error("channel %0d: owned while unsynchronized", c);

    // The owner is a frame without a verdict
    assert property (@(posedge clk) disable iff (!rst_n)
      chan_q[c].owned |->
        chan_q[c].owner_lane[LANE_W-1] == 1'(VENUE) &&
        !known_q[chan_q[c].owner_lane[0]][VERDICT_TABLE_W'(chan_q[c].owner_frame)])
    else $error("channel %0d: owner has a verdict", c);
  end

endmodule

bind sng_venue_pipe sng_ab_tracker_chk #(
    .VENUE(VENUE)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_valid   (head_valid),
    .head_ready   (head_ready),
    .head         (head),
    .verdict_valid(verdict_valid),
    .verdict      (verdict),
    .fwd_valid    (fwd_valid),
    .fwd_ready    (fwd_ready),
    .fwd          (fwd),
    .take         (take),
    .offer_valid  (offer_valid),
    .chan_q       (chan_q),
    .known_q      (known_q),
    .grant        (grant)
);
