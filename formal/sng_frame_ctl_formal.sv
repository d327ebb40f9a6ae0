// Frame controller proof harness

module sng_frame_ctl_formal
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
#(
    parameter int unsigned PROOF_LANES = 1,
    parameter int unsigned PROOF_TAGS = 2,
    parameter int unsigned ITEMS = 2
) (
    input logic clk,
    input logic rst_n,

    // Choices of the sequencer and the pipeline, one set a cycle
    input logic [PROOF_LANES-1:0]              open_go,
    input logic [PROOF_LANES-1:0][FRAME_W-1:0] open_frame,
    input logic [PROOF_LANES-1:0]              open_known,
    input logic [PROOF_LANES-1:0]              open_kill,
    input logic [PROOF_LANES-1:0]              close_go,
    input logic [PROOF_LANES-1:0]              verdict_go,
    input logic [PROOF_LANES-1:0]              verdict_kill,
    input logic [     VENUES-1:0]              take_go,
    input logic [     VENUES-1:0][FRAME_W-1:0] take_frame,
    input logic [     VENUES-1:0]              take_verdict,
    input logic [     VENUES-1:0]              take_kill,
    input logic [      ITEMS-1:0]              item_add,
    input logic [      ITEMS-1:0][ LANE_W-1:0] item_lane,
    input logic [      ITEMS-1:0]              item_retire,
    input logic [      ITEMS-1:0]              item_trigger,
    input logic                                msg_ready
);

  localparam int unsigned TAG_INDEX_W = $clog2(TAGS);

  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain[1] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(verdict_t)
  ) verdict[LANES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_track_if frames (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(trig_msg_t)
  ) verdict_msg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(logic [TAG_W-1:0])
  ) trig_sent (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sng_ecc_ctl_if ecc_ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ecc_ctl.inhibit     = 1'b0;
  assign ecc_ctl.rebuild_all = 1'b0;

  sng_frame_ctl #(
      .DRAIN_SOURCES(1),
      .SWEEP_UNITS  (1'b0),
      .EPOCH_CYCLES (4),
      .TAG_COUNT    (PROOF_TAGS)
  ) u_ctl (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl),
      .drain      (drain),
      .verdict    (verdict),
      .frames     (frames),
      .verdict_msg(verdict_msg),
      .trig_sent  (trig_sent),
      .ecc_ctl    (ecc_ctl)
  );

  // Lane state of the abstract sequencer: the frame in use and one closed frame still without its verdict
  logic                                             started_q = 1'b0;
  logic          [PROOF_LANES-1:0]                  use_q;
  logic          [PROOF_LANES-1:0]                  closed_q;
  logic          [PROOF_LANES-1:0]                  judged_q;
  logic          [PROOF_LANES-1:0][    FRAME_W-1:0] frame_q;
  logic          [PROOF_LANES-1:0]                  older_q;
  logic          [PROOF_LANES-1:0][    FRAME_W-1:0] older_frame_q;
  logic          [PROOF_LANES-1:0][            1:0] recent_q;
  logic          [PROOF_LANES-1:0][TAG_FRAME_W-1:0] recent_tag_q;
  logic          [       TAGS-1:0]                  busy_q;

  // Work in flight: records, walks and updates, each with its tag and epoch
  logic          [      ITEMS-1:0]                  item_q;
  logic          [      ITEMS-1:0][      TAG_W-1:0] item_tag_q;
  logic          [      ITEMS-1:0][    EPOCH_W-1:0] item_epoch_q;
  logic          [      ITEMS-1:0]                  trig_pick;
  logic          [      TAG_W-1:0]                  trig_tag;
  logic          [     EPOCHS-1:0]                  busy;

  // Slot offers of the cycle before, which the takes answer
  logic          [     VENUES-1:0]                  offer_valid_q;
  logic          [     VENUES-1:0][     SLOT_W-1:0] offer_slot_q;

  track_to_ctl_t                                    track;
  logic          [       TAGS-1:0]                  tag_busy;
  logic          [      TAG_W-1:0]                  msg_tag;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q ? rst_n : !rst_n);
  end

  function automatic logic [TAG_W-1:0] tag_of(input int unsigned lane,
                                              input logic [FRAME_W-1:0] frame);
    return TAG_W'(lane * TAG_FRAMES) | TAG_W'(frame[TAG_FRAME_W-1:0]);
  endfunction

  // Drive the sequencer events
  always_comb begin
    track = '0;
    for (int l = 0; l < PROOF_LANES; l++) begin
      track.open[l] = open_go[l];
      track.open_frame[l] = open_frame[l];
      track.open_verdict[l] = open_known[l];
      track.open_kill[l] = open_known[l] && open_kill[l];
      track.close[l] = close_go[l];
      track.close_frame[l] = frame_q[l];
    end

    // Report each take with or without the verdict of its take cycle
    for (int v = 0; v < VENUES; v++) begin
      track.take[v].valid = take_go[v];
      track.take[v].lane = '0;
      track.take[v].frame = take_frame[v];
      track.take[v].slot = offer_slot_q[v];
      track.take[v].verdict = take_verdict[v];
      track.take[v].kill = take_verdict[v] && take_kill[v];
    end
  end

  // Take only the slot offered to the venue in the cycle before
  always_comb begin
    for (int v = 0; v < VENUES; v++) begin
      if (started_q && rst_n) begin
        assume (!take_go[v] || offer_valid_q[v]);
      end else begin
        assume (!take_go[v]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
      offer_slot_q  <= '0;
    end else begin
      offer_valid_q <= frames.slots.offer_valid;
      offer_slot_q  <= frames.slots.offer_slot;
    end
  end

  assign frames.frames = track;

  for (genvar l = 0; l < LANES; l++) begin : g_verdict
    if (l < PROOF_LANES) begin : g_used
      assign verdict[l].valid = verdict_go[l];
      assign verdict[l].data = '{
              lane: LANE_W'(l),
              frame: older_q[l] ? older_frame_q[l] : open_go[l] ? open_frame[l] : frame_q[l],
              kill: verdict_kill[l],
              reason: verdict_kill[l] ? VR_FCS : VR_COMMIT
          };
    end else begin : g_idle
      assign verdict[l].valid = 1'b0;
      assign verdict[l].data  = '0;
    end
  end

  // Frames open on a tag that was free, close once, and get one verdict each, in frame order
  always_comb begin
    for (int l = 0; l < PROOF_LANES; l++) begin
      if (started_q && rst_n) begin
        if (open_go[l]) begin
          assume (!use_q[l] || closed_q[l]);
          assume (!(older_q[l] && use_q[l] && !judged_q[l]));
          assume (!open_known[l] || !(older_q[l] || (use_q[l] && !judged_q[l])));
          assume (!busy_q[tag_of(l, open_frame[l])]);
          assume (open_frame[l][TAG_FRAME_W-1:0] < TAG_FRAME_W'(PROOF_TAGS));
          assume (recent_q[l] == '0 || recent_tag_q[l] != open_frame[l][TAG_FRAME_W-1:0]);
        end
        if (close_go[l]) begin
          assume (use_q[l] && !closed_q[l] && !open_go[l]);
        end
        if (verdict_go[l]) begin
          assume (older_q[l] || (open_go[l] ? !open_known[l] && !(use_q[l] && !judged_q[l]) :
                                  (use_q[l] && !judged_q[l])));
        end
      end else begin
        assume (!open_go[l] && !close_go[l] && !verdict_go[l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_q <= '0;
      closed_q <= '0;
      judged_q <= '0;
      frame_q <= '0;
      older_q <= '0;
      older_frame_q <= '0;
      recent_q <= '0;
      recent_tag_q <= '0;
      busy_q <= '0;
    end else begin
      // The sequencer sees the busy flags a cycle late
      busy_q <= tag_busy;
      for (int l = 0; l < PROOF_LANES; l++) begin
        recent_q[l] <= {recent_q[l][0], open_go[l]};
        if (verdict_go[l] && older_q[l]) begin
          older_q[l] <= 1'b0;
        end
        if (open_go[l]) begin
          // A closed frame still without its verdict waits behind the new one
          if (use_q[l] && !judged_q[l]) begin
            older_q[l] <= 1'b1;
            older_frame_q[l] <= frame_q[l];
          end
          use_q[l] <= 1'b1;
          closed_q[l] <= 1'b0;
          judged_q[l] <= open_known[l] || (verdict_go[l] && !older_q[l]);
          frame_q[l] <= open_frame[l];
          recent_tag_q[l] <= open_frame[l][TAG_FRAME_W-1:0];
        end else begin
          if (close_go[l]) begin
            closed_q[l] <= 1'b1;
          end
          if (verdict_go[l] && !older_q[l]) begin
            judged_q[l] <= 1'b1;
          end
        end
      end
    end
  end

  // Work is added only for a frame in use and not yet closed, in the current epoch
  always_comb begin
    trig_pick = '0;
    trig_tag = '0;
    busy = '0;
    for (int i = 0; i < ITEMS; i++) begin
      if (item_q[i]) begin
        busy[item_epoch_q[i]] = 1'b1;
      end
      if (started_q && rst_n) begin
        if (item_add[i]) begin
          assume (!item_q[i] && int'(item_lane[i]) < PROOF_LANES);
          assume (use_q[item_lane[i]] && !closed_q[item_lane[i]]);
        end
        if (item_retire[i]) begin
          assume (item_q[i]);
        end
      end else begin
        assume (!item_add[i] && !item_retire[i]);
      end
      if (item_retire[i] && item_trigger[i] && trig_pick == '0) begin
        trig_pick[i] = 1'b1;
        trig_tag = item_tag_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_q <= '0;
      item_tag_q <= '0;
      item_epoch_q <= '0;
    end else begin
      for (int i = 0; i < ITEMS; i++) begin
        if (item_add[i]) begin
          item_q[i] <= 1'b1;
          item_tag_q[i] <= tag_of(int'(item_lane[i]), frame_q[item_lane[i]]);
          item_epoch_q[i] <= ctl.epoch;
        end else if (item_retire[i]) begin
          item_q[i] <= 1'b0;
        end
      end
    end
  end

  assign drain[0].busy = busy;
  assign drain[0].inhibit_valid = 1'b0;
  assign drain[0].inhibit_epoch = '0;
  assign drain[0].sweep_done = 1'b0;
  assign drain[0].sweep_token = '0;
  assign trig_sent.valid = |trig_pick;
  assign trig_sent.data = trig_tag;
  assign verdict_msg.ready = msg_ready;

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    assign tag_busy[t] = frames.slots.tag_busy[t/TAG_FRAMES][t%TAG_FRAMES];
  end

  assign msg_tag = verdict_msg.data.tag;

  // A verdict message waits for all work of its tag, and a tag is opened again only once its work has drained
  always_comb begin
    if (started_q && rst_n) begin
      for (int i = 0; i < ITEMS; i++) begin
        assert (!(verdict_msg.valid && item_q[i] && item_tag_q[i] == msg_tag));
        for (int l = 0; l < PROOF_LANES; l++) begin
          assert (!(open_go[l] && item_q[i] && item_tag_q[i] == tag_of(l, open_frame[l])));
        end
      end
    end
  end

  // Reach a message, a tag used again after its message, and a late kill of a closed frame
  logic [TAGS-1:0] messaged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      messaged_q <= '0;
    end else if (verdict_msg.valid && msg_ready) begin
      messaged_q[msg_tag] <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      cover (verdict_msg.valid && msg_ready);
      cover (open_go[0] && messaged_q[tag_of(0, open_frame[0])]);
      cover (verdict_go[0] && older_q[0] && verdict_kill[0]);
      cover (take_go[0] && take_go[1]);
      cover (ctl.slot_release != '0);
    end
  end

endmodule
