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

  logic [TAGS-1:0] sent_q;
  logic [TAGS-1:0] trig_seen_q;

  // Slots are taken only when free, and never twice in one cycle
  for (genvar v = 0; v < VENUES; v++) begin : g_take
    assert property (@(posedge clk) disable iff (!rst_n)
      !track.take[v] || (ctl_state.offer_valid[v] && slot_q[ctl_state.offer_slot[v]] == SLOT_FREE))
    else $error("venue %0d took a slot that is not free", v);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    !(track.take[0] && track.take[1]) || ctl_state.offer_slot[0] != ctl_state.offer_slot[1])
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
  end

`ifndef FORMAL
  // The oldest live epoch moves only towards the current one
  assert property (@(posedge clk) disable iff (!rst_n) oldest_q != $past(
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
