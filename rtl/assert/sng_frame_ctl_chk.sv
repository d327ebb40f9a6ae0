// Frame controller checks

module sng_frame_ctl_chk
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input track_to_ctl_t               track,
    input ctl_to_track_t               ctl_state,
    input slot_state_e   [  SLOTS-1:0] slot_q,
    input logic          [  SLOTS-1:0] release_q,
    input logic          [  SLOTS-1:0] slot_release,
    input logic          [EPOCH_W-1:0] epoch_q,
    input logic          [EPOCH_W-1:0] oldest_q,
    input logic                        msg_valid,
    input logic                        msg_ready,
    input trig_msg_t                   msg,
    input logic                        trig_valid,
    input logic          [  TAG_W-1:0] trig_tag,
    input logic          [   TAGS-1:0] tag_busy
);

  logic [  TAGS-1:0]             sent_q;
  logic [  TAGS-1:0]             trig_seen_q;

  // Hold the offers of the cycle before, and the slots that a reported take owns until their release
  logic [VENUES-1:0]             offer_valid_q;
  logic [VENUES-1:0][SLOT_W-1:0] offer_slot_q;
  logic [ SLOTS-1:0]             owned_q;
  logic [ SLOTS-1:0]             pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
      offer_slot_q <= '0;
      owned_q <= '0;
    end else begin
      offer_valid_q <= ctl_state.offer_valid;
      offer_slot_q <= ctl_state.offer_slot;
      owned_q <= owned_q & ~release_q;
      for (int v = 0; v < VENUES; v++) begin
        if (track.take[v].valid) begin
          owned_q[track.take[v].slot] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    pending = '0;
    for (int v = 0; v < VENUES; v++) begin
      if (track.take[v].valid) begin
        pending[track.take[v].slot] = 1'b1;
      end
    end
  end

  // A take names the slot offered to its venue in the take cycle, which is still free and has no owner
  for (genvar v = 0; v < VENUES; v++) begin : g_take
    a_take_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
      !track.take[v].valid || (offer_valid_q[v] && offer_slot_q[v] == track.take[v].slot))
    else $error("venue %0d took slot %0d that it was not offered", v, track.take[v].slot);

    a_take_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      !track.take[v].valid || (slot_q[track.take[v].slot] == SLOT_FREE && !owned_q[track.take[v].slot]))
    else $error("venue %0d took slot %0d that is not free", v, track.take[v].slot);

    // A slot whose take is still being reported is not offered again
    a_offer_not_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ctl_state.offer_valid[v] || !pending[ctl_state.offer_slot[v]])
    else
      $error("slot %0d offered to venue %0d while its take is pending", ctl_state.offer_slot[v], v);
  end

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(track.take[0].valid && track.take[1].valid) || track.take[0].slot != track.take[1].slot)
  else $error("one slot taken by both venues");

  // Track the slots that were free a cycle ago
  logic [SLOTS-1:0] was_free_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_free_q <= '1;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        was_free_q[k] <= slot_q[k] == SLOT_FREE;
      end
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n) !release_q[k] || slot_q[k] == SLOT_FREE)
    else $error("slot %0d released but not free", k);

    assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[k] != SLOT_FREE || was_free_q[k] || slot_release[k])
    else $error("slot %0d became free without a release", k);

    // An owned slot reads free only in its release cycle, so it never has two owners
    a_slot_owned :
    assert property (@(posedge clk) disable iff (!rst_n) !owned_q[k] || slot_q[k] != SLOT_FREE || release_q[k])
    else $error("slot %0d free while its frame still owns it", k);
  end

`ifndef FORMAL
  // Hold off the checks that look back for the first cycle after reset, whose past values can predate a reset of
  // one edge. The flop gates their antecedents, because disable iff reads its current value, already set then.
  logic was_up_q;

  always_ff @(posedge clk) was_up_q <= rst_n;

  // The oldest live epoch moves only towards the current one
  assert property (@(posedge clk) disable iff (!rst_n) was_up_q && oldest_q != $past(
      oldest_q
  ) |-> $past(
      oldest_q
  ) != $past(
      epoch_q
  ))
  else $error("oldest epoch passed the current one");

  assert property (@(posedge clk) disable iff (!rst_n)
    msg_valid && !msg_ready |=> msg_valid && $stable(
      msg
  ))
  else $error("verdict message changed under backpressure");
`endif

  // Tags: opened free, one verdict message per use, triggers only while in use
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      !track.open[l] || !tag_busy[l*TAG_FRAMES+int'(track.open_frame[l][TAG_FRAME_W-1:0])])
    else $error("lane %0d opened a busy tag", l);

    assert property (@(posedge clk) disable iff (!rst_n)
      !track.close[l] || tag_busy[l*TAG_FRAMES+int'(track.close_frame[l][TAG_FRAME_W-1:0])])
    else $error("lane %0d closed a free tag", l);

    // A tag whose use had a trigger is opened again only after its verdict message
    assert property (@(posedge clk) disable iff (!rst_n)
      !track.open[l] || !trig_seen_q[l*TAG_FRAMES+int'(track.open_frame[l][TAG_FRAME_W-1:0])] ||
        sent_q[l*TAG_FRAMES+int'(track.open_frame[l][TAG_FRAME_W-1:0])])
    else $error("lane %0d reopened a tag whose verdict message was never sent", l);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !trig_valid || tag_busy[trig_tag])
  else $error("trigger reported for a tag not in use");

  // No trigger of a tag's use leaves after that use's verdict message
  assert property (@(posedge clk) disable iff (!rst_n) !trig_valid || !sent_q[trig_tag])
  else $error("trigger of tag %0h after its verdict message", trig_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
    !(msg_valid && msg_ready) || (!sent_q[msg.tag] && trig_seen_q[msg.tag]))
  else $error("second verdict message, or one without a trigger, for tag %0h", msg.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= '0;
      trig_seen_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (track.open[l]) begin
          sent_q[l*TAG_FRAMES+int'(track.open_frame[l][TAG_FRAME_W-1:0])] <= 1'b0;
          trig_seen_q[l*TAG_FRAMES+int'(track.open_frame[l][TAG_FRAME_W-1:0])] <= 1'b0;
        end
      end
      if (trig_valid) begin
        trig_seen_q[trig_tag] <= 1'b1;
      end
      if (msg_valid && msg_ready) begin
        sent_q[msg.tag] <= 1'b1;
      end
    end
  end

endmodule

bind sng_frame_ctl sng_frame_ctl_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .track       (track),
    .ctl_state   (ctl_state),
    .slot_q      (slot_q),
    .release_q   (release_q),
    .slot_release(ctl.slot_release),
    .epoch_q     (epoch_q),
    .oldest_q    (oldest_q),
    .msg_valid   (verdict_msg.valid),
    .msg_ready   (verdict_msg.ready),
    .msg         (verdict_msg.data),
    .trig_valid  (trig_sent.valid),
    .trig_tag    (trig_sent.data),
    .tag_busy    (ctl_state.tag_busy)
);
