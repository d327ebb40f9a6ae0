// A/B sequencer and slice switch

module sng_ab_tracker
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the gap hold of the shared configuration is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    sng_stream_if.dst lane_in  [ LANES],
    sng_pulse_if.dst  verdict  [ LANES],
    sng_stream_if.src slice_out[SLICES],
    sng_pulse_if.src  gap_note [SLICES],
    sng_stream_if.dst ecc_gap  [SLICES],
    sng_ctl_if.unit   ctl,
    sng_drain_if.unit drain,

    sng_track_if.tracker frames,

    sng_host_if.unit host,

    output logic [LANES-1:0][EV_TRACK_COUNT-1:0] lane_events,
    output logic                                 init_done
);

  track_to_ctl_t track;
  ctl_to_track_t ctl_state;

  localparam int unsigned LPV = LANES_PER_VENUE;

  // Flattened lane and verdict ports
  logic        [  LANES-1:0]                   head_valid;
  logic        [  LANES-1:0]                   head_ready;
  lane_rec_t   [  LANES-1:0]                   head;
  logic        [  LANES-1:0][SLICE_HASH_W-1:0] head_hash;
  logic        [  LANES-1:0][     SLICE_W-1:0] head_slice;
  logic        [  LANES-1:0]                   verdict_valid;
  verdict_t    [  LANES-1:0]                   verdict_data;

  // Venue pipes to the switch
  logic        [ VENUES-1:0]                   fwd_valid;
  logic        [ VENUES-1:0]                   fwd_ready;
  slice_rec_t  [ VENUES-1:0]                   fwd;
  logic        [ VENUES-1:0][     SLICE_W-1:0] fwd_slice;
  logic        [ VENUES-1:0][      EPOCHS-1:0] pipe_busy;
  logic        [ EPOCHS-1:0]                   switch_busy;
  logic        [ VENUES-1:0]                   note_valid;
  logic        [ VENUES-1:0]                   note_ready;
  gap_note_t   [ VENUES-1:0]                   note;
  logic                                        note_sel;
  logic                                        note_turn_q;
  logic        [ SLICES-1:0]                   out_valid;
  logic        [ SLICES-1:0]                   out_ready;
  slice_rec_t  [ SLICES-1:0]                   out_rec;

  // Host access
  logic                                        host_accept;
  logic                                        indirect_sel;
  logic                                        channel_sel;
  logic                                        channel_addr_ok;
  logic                                        indirect_addr_ok;
  logic                                        host_venue;
  logic        [ VENUES-1:0]                   channel_write;
  chan_state_t [ VENUES-1:0]                   channel_view;
  // The owner's lane and frame are not part of the channel word
  /* verilator lint_off UNUSEDSIGNAL */
  chan_state_t                                 view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ VENUES-1:0]                   channel_committed_top;
  logic        [ VENUES-1:0]                   channel_speculative_top;
  logic        [SLICE_W-1:0]                   table_read;
  logic                                        rsp_valid_q;
  host_rsp_t                                   rsp_q;
  logic                                        running;

  // Gap requests of the slices
  logic        [ SLICES-1:0]                   request_q;
  ecc_gap_t    [ SLICES-1:0]                   request_data_q;
  logic        [ VENUES-1:0][      SLICES-1:0] request_turn_q;
  logic        [ VENUES-1:0]                   ecc_valid;
  logic        [ VENUES-1:0][     SLICE_W-1:0] ecc_slice;
  logic        [ VENUES-1:0]                   ecc_take;
  logic        [ SLICES-1:0]                   request_done;

  // Connect the lanes. Mask the registered pop with the reset, so that no lane pops while rst_n is low, like the
  // host ready.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign head_valid[l] = lane_in[l].valid;
    assign head[l] = lane_in[l].data;
    assign head_hash[l] = lane_in[l].data.slice_hash;
    assign lane_in[l].ready = head_ready[l] && rst_n;
    assign verdict_valid[l] = verdict[l].valid;
    assign verdict_data[l] = verdict[l].data;
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign slice_out[s].valid = out_valid[s];
    assign slice_out[s].data = out_rec[s];
    assign out_ready[s] = slice_out[s].ready;
  end

  // Lanes open one cycle after reset, and close as soon as reset is asserted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  assign running = init_done && rst_n;

  // Decode host requests
  assign host_accept = host.req_valid && host.req_ready;
  assign indirect_sel = host.req.table_sel == TBL_INDIRECT;
  assign channel_sel = host.req.table_sel == TBL_CHANNEL;
  assign indirect_addr_ok = host.req.addr < HOST_ADDR_W'(INDIRECT_ENTRIES);
  assign channel_addr_ok = host.req.addr < HOST_ADDR_W'(VENUES * CHANNELS);
  assign host_venue = host.req.addr[CHAN_W];
  assign view = channel_view[host_venue];

  // A write to an owned channel is refused
  always_comb begin
    channel_write = '0;
    channel_write[host_venue] = host_accept && channel_sel && channel_addr_ok &&
                                host.req.op == HOST_WRITE && !view.owned;
  end

  for (genvar v = 0; v < VENUES; v++) begin : g_venue
    sng_venue_pipe #(
        .VENUE(v)
    ) u_pipe (
        .clk                 (clk),
        .rst_n               (rst_n),
        .enable              (running),
        .gap_hold            (cfg.gap_hold),
        .head_valid          (head_valid[v*LPV+:LPV]),
        .head_ready          (head_ready[v*LPV+:LPV]),
        .head                (head[v*LPV+:LPV]),
        .head_slice          (head_slice[v*LPV+:LPV]),
        .verdict_valid       (verdict_valid[v*LPV+:LPV]),
        .verdict             (verdict_data[v*LPV+:LPV]),
        .fwd_valid           (fwd_valid[v]),
        .fwd_ready           (fwd_ready[v]),
        .fwd                 (fwd[v]),
        .fwd_slice           (fwd_slice[v]),
        .epoch               (ctl.epoch),
        .tag_busy            (ctl_state.tag_busy[v*LPV+:LPV]),
        .offer_valid         (ctl_state.offer_valid[v]),
        .offer_slot          (ctl_state.offer_slot[v]),
        .tag_open            (track.open[v*LPV+:LPV]),
        .tag_open_frame      (track.open_frame[v*LPV+:LPV]),
        .tag_open_verdict    (track.open_verdict[v*LPV+:LPV]),
        .tag_open_kill       (track.open_kill[v*LPV+:LPV]),
        .tag_close           (track.close[v*LPV+:LPV]),
        .tag_close_frame     (track.close_frame[v*LPV+:LPV]),
        .take                (track.take[v]),
        .note_valid          (note_valid[v]),
        .note_ready          (note_ready[v]),
        .note                (note[v]),
        .busy                (pipe_busy[v]),
        .lane_events         (lane_events[v*LPV+:LPV]),
        .ecc_valid           (ecc_valid[v]),
        .ecc_channel         (request_data_q[ecc_slice[v]].channel),
        .ecc_lane            (request_data_q[ecc_slice[v]].lane[0]),
        .ecc_take            (ecc_take[v]),
        .host_channel        (host.req.addr[CHAN_W-1:0]),
        .host_write          (channel_write[v]),
        .host_seq            (host.req.wdata[SEQ_W-1:0]),
        .host_sync           (host.req.wdata[CHAN_WORD_SYNC]),
        .host_view           (channel_view[v]),
        .host_committed_top  (channel_committed_top[v]),
        .host_speculative_top(channel_speculative_top[v])
    );
  end

  sng_slice_switch u_switch (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_hash  (head_hash),
      .head_slice (head_slice),
      .in_valid   (fwd_valid),
      .in_ready   (fwd_ready),
      .in_rec     (fwd),
      .in_slice   (fwd_slice),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_rec    (out_rec),
      .table_write(host_accept && indirect_sel && indirect_addr_ok && host.req.op == HOST_WRITE),
      .table_index(host.req.addr[SLICE_HASH_W-1:0]),
      .table_data (host.req.wdata[SLICE_W-1:0]),
      .table_read (table_read),
      .busy       (switch_busy)
  );

  // Report queued records to the frame controller
  assign drain.busy = pipe_busy[0] | pipe_busy[1] | switch_busy;
  assign drain.inhibit_valid = 1'b0;
  assign drain.inhibit_epoch = '0;
  assign drain.sweep_done = 1'b0;
  assign drain.sweep_token = '0;

  // Broadcast gap notes to every slice, one a cycle, the venues taking turns
  assign note_sel = note_valid[note_turn_q] ? note_turn_q : !note_turn_q;
  assign note_ready = note_valid & (VENUES'(1) << note_sel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_turn_q <= 1'b0;
    end else if (|note_valid) begin
      note_turn_q <= !note_sel;
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_note
    assign gap_note[s].valid = |note_valid;
    assign gap_note[s].data  = note[note_sel];
  end

  // The sweep that clears a gap must start after the slices have the note
  // A held gap request raises the sweep at once, so that its inhibit is in force while it waits for the note
  // register, and the note then starts the sweep again.
  assign track.gap = |note_valid || |request_q;

  // Exchange frame and slot state with the frame controller
  assign frames.frames = track;
  assign ctl_state = frames.slots;

  // Answer host requests one cycle after they are taken
  assign host.req_ready = running;
  assign host.rsp_valid = rsp_valid_q;
  assign host.rsp = rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= host_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (host_accept) begin
      rsp_q <= '0;
      if (indirect_sel && indirect_addr_ok && host.req.op inside {HOST_READ, HOST_WRITE}) begin
        rsp_q.rdata[SLICE_W-1:0] <= table_read;
      end else if (channel_sel && channel_addr_ok && host.req.op == HOST_READ) begin
        rsp_q.rdata[SEQ_W-1:0] <= view.committed;
        rsp_q.rdata[2*SEQ_W-1:SEQ_W] <= view.speculative;
        rsp_q.rdata[2*SEQ_W+:GAP_EPOCH_W] <= view.gap_epoch;
        rsp_q.rdata[CHAN_WORD_SYNC] <= view.synced;
        rsp_q.rdata[CHAN_WORD_OWNED] <= view.owned;
        rsp_q.rdata[CHAN_WORD_COMMITTED_TOP] <= channel_committed_top[host_venue];
        rsp_q.rdata[CHAN_WORD_SPECULATIVE_TOP] <= channel_speculative_top[host_venue];
      end else if (channel_sel && channel_addr_ok && host.req.op == HOST_WRITE) begin
        rsp_q.error <= view.owned;
      end else begin
        rsp_q.error <= 1'b1;
      end
    end
  end

  // Hold one gap request per slice, and take no other until it is declared
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_ecc_gap
    assign ecc_gap[slice].ready = running && !request_q[slice];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_q[slice] <= 1'b0;
      end else if (ecc_gap[slice].valid && ecc_gap[slice].ready) begin
        request_q[slice] <= 1'b1;
      end else if (request_done[slice]) begin
        request_q[slice] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ecc_gap[slice].valid && ecc_gap[slice].ready) begin
        request_data_q[slice] <= ecc_gap[slice].data;
      end
    end
  end

  // Offer each venue the held request of the next slice in turn
  always_comb begin
    request_done = '0;
    for (int v = 0; v < VENUES; v++) begin
      ecc_valid[v] = 1'b0;
      ecc_slice[v] = '0;
      for (int step = SLICES - 1; step >= 0; step--) begin
        for (int s = 0; s < SLICES; s++) begin
          if (request_turn_q[v][s] && request_q[(s+step)%SLICES]
              && request_data_q[(s+step)%SLICES].venue == 1'(v)) begin
            ecc_valid[v] = 1'b1;
            ecc_slice[v] = SLICE_W'((s + step) % SLICES);
          end
        end
      end
      if (ecc_take[v]) begin
        request_done[ecc_slice[v]] = 1'b1;
      end
    end
  end

  // Pass the turn to the slice after the one served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VENUES; v++) begin
        request_turn_q[v] <= SLICES'(1);
      end
    end else begin
      for (int v = 0; v < VENUES; v++) begin
        if (ecc_take[v]) begin
          request_turn_q[v] <= SLICES'(1) << ((32'(ecc_slice[v]) + 1) % SLICES);
        end
      end
    end
  end

endmodule
