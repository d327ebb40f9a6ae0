// Ingress parser

module sng_ingress_parser
  import sng_pkg::*;
  import sng_ingress_parser_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // The unit reads only its own lane's fields of the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  enable,
    input  logic             [        AXIS_W-1:0] s_axis_tdata,
    input  logic             [   AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                                  s_axis_tlast,
    input  logic                                  s_axis_tuser,
    input  logic                                  s_axis_tvalid,
    output logic                                  s_axis_tready,
           sng_stream_if.src                      rec_out,
           sng_pulse_if.src                       verdict,
    output logic             [EV_PARSE_COUNT-1:0] events
);

  localparam int unsigned TIMER_W = 17;
  localparam int unsigned IP_SUM_W = 21;
  localparam int unsigned UDP_SUM_W = 32;
  localparam int unsigned LANE_REC_W = $bits(lane_rec_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(LANE_FIFO_DEPTH + 3);
  localparam logic [POS_W-1:0] POS_LIMIT = {{(POS_W - 4) {1'b1}}, 4'b0000};

  // Input stage
  logic                                accept;
  logic                                in_frame_q;
  logic           [         POS_W-1:0] pos_q;
  logic           [       TIMER_W-1:0] idle_q;
  logic                                timer_done_q;
  logic                                timeout_fire;
  logic           [  BEAT_BYTES_W-1:0] beat_bytes;

  // First pipeline stage
  logic                                s1_valid_q;
  logic                                s1_token_q;
  logic                                s1_start_q;
  logic                                s1_last_q;
  logic                                s1_user_q;
  logic           [         POS_W-1:0] s1_pos_q;
  logic           [  BEAT_BYTES_W-1:0] s1_bytes_q;
  logic           [        AXIS_W-1:0] s1_data_q;

  beat_check_t                         s1_check;
  logic           [     HDR_OFF_W-3:0] payload_word;
  logic           [    BEAT_WORDS-1:0] ip_words;
  logic           [    BEAT_WORDS-1:0] udp_words;
  logic           [              16:0] udp_extra;

  // Second pipeline stage
  logic                                s2_valid_q;
  logic                                s2_token_q;
  logic                                s2_start_q;
  logic                                s2_last_q;
  logic                                s2_user_q;
  beat_check_t                         s2_check_q;
  logic                                ip_sum_ok;
  logic                                udp_sum_ok;
  logic                                rec_complete;
  rec_body_t                           rec_body;
  logic           [  SLICE_HASH_W-1:0] rec_slice_hash;
  logic           [      BUCKET_W-1:0] rec_bucket0;
  logic           [      BUCKET_W-1:0] rec_bucket1;

  // Frame state
  logic                                open_q;
  logic                                numbered_q;
  logic                                header_pass_q;
  logic           [   REC_COUNT_W-1:0] rec_count_q;
  logic           [   REC_COUNT_W-1:0] rec_total_q;
  parse_outcome_e                      reason_q;
  logic           [       FRAME_W-1:0] frame_q;
  logic           [       FRAME_W-1:0] next_frame_q;

  logic                                open;
  logic                                numbered;
  logic                                header_pass;
  logic           [   REC_COUNT_W-1:0] rec_count;
  parse_outcome_e                      reason;
  parse_outcome_e                      found;
  parse_outcome_e                      counted;
  logic                                push;
  logic           [       FRAME_W-1:0] push_frame;
  lane_rec_t                           push_rec;
  // The parser needs only the queue's full flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                fifo_full;
  logic                                fifo_valid;
  logic           [    LANE_REC_W-1:0] fifo_data;

  // Outputs
  logic                                verdict_valid_q;
  verdict_t                            verdict_q;
  logic           [EV_PARSE_COUNT-1:0] events_q;
  logic           [EV_PARSE_COUNT-1:0] events_d;

  // Accept a beat in every cycle once the unit is out of reset and enabled
  assign s_axis_tready = rst_n && enable;
  assign accept = s_axis_tvalid && s_axis_tready;
  assign beat_bytes = BEAT_BYTES_W'($countones(s_axis_tkeep));

  // Time the gap between beats inside a frame
  assign timeout_fire = in_frame_q && !accept && !timer_done_q && cfg.frame_timeout != '0
                     && idle_q + 1'b1 == TIMER_W'(cfg.frame_timeout);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      pos_q        <= '0;
      idle_q       <= '0;
      timer_done_q <= 1'b0;
    end else if (accept) begin
      in_frame_q <= !s_axis_tlast;
      pos_q <= s_axis_tlast ? '0 : (pos_q == POS_LIMIT ? POS_LIMIT : pos_q + POS_W'(BEAT_BYTES));
      idle_q <= '0;
      if (s_axis_tlast) begin
        timer_done_q <= 1'b0;
      end
    end else if (in_frame_q) begin
      if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
      if (timeout_fire) begin
        timer_done_q <= 1'b1;
      end
    end
  end

  // Register the beat, or a timeout in a cycle without one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_token_q <= 1'b0;
      s1_start_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_user_q  <= 1'b0;
      s1_pos_q   <= '0;
      s1_bytes_q <= '0;
    end else begin
      s1_valid_q <= accept;
      s1_token_q <= timeout_fire;
      s1_start_q <= accept && !in_frame_q;
      s1_last_q  <= accept && s_axis_tlast;
      s1_user_q  <= accept && s_axis_tlast && s_axis_tuser;
      if (accept) begin
        s1_pos_q   <= pos_q;
        s1_bytes_q <= beat_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_data_q <= s_axis_tdata;
    end
  end

  // Header checks and checksums
  sng_parser_header u_header (
      .clk            (clk),
      .rst_n          (rst_n),
      .lane_enable    (cfg.lane_enable[LANE]),
      .vlan_required  (cfg.vlan_required[LANE]),
      .vlan_id        (cfg.vlan_id[LANE]),
      .udp_port       (cfg.udp_port[LANE]),
      .max_frame_bytes(cfg.max_frame_bytes),
      .beat_valid     (s1_valid_q),
      .beat_start     (s1_start_q),
      .beat_last      (s1_last_q),
      .beat_pos       (s1_pos_q),
      .beat_bytes     (s1_bytes_q),
      .beat_data      (s1_data_q),
      .next_beat_valid(accept),
      .next_beat_start(!in_frame_q),
      .next_beat_last (s_axis_tlast),
      .next_beat_index(pos_q[POS_W-1:4]),
      .next_beat_bytes(beat_bytes),
      .next_beat_data (s_axis_tdata),
      .check          (s1_check),
      .payload_word   (payload_word),
      .ip_words       (ip_words),
      .udp_words      (udp_words),
      .udp_extra      (udp_extra)
  );

  sng_csum_acc #(
      .WIDTH(IP_SUM_W)
  ) u_ip_csum (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s1_valid_q),
      .first  (s1_start_q),
      .data   (s1_data_q),
      .word_en(ip_words),
      .extra  ('0),
      .sum_ok (ip_sum_ok)
  );

  sng_csum_acc #(
      .WIDTH(UDP_SUM_W)
  ) u_udp_csum (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s1_valid_q),
      .first  (s1_start_q),
      .data   (s1_data_q),
      .word_en(udp_words),
      .extra  (udp_extra),
      .sum_ok (udp_sum_ok)
  );

  // Record extraction
  sng_parser_extract u_extract (
      .clk           (clk),
      .rst_n         (rst_n),
      .hash_seed     (cfg.hash_seed),
      .beat_valid    (s1_valid_q),
      .beat_pos      (s1_pos_q),
      .beat_bytes    (s1_bytes_q),
      .beat_data     (s1_data_q),
      .payload_word  (payload_word),
      .rec_complete  (rec_complete),
      .rec_body      (rec_body),
      .rec_slice_hash(rec_slice_hash),
      .rec_bucket0   (rec_bucket0),
      .rec_bucket1   (rec_bucket1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_token_q <= 1'b0;
      s2_start_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_user_q  <= 1'b0;
      s2_check_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_token_q <= s1_token_q;
      s2_start_q <= s1_start_q;
      s2_last_q  <= s1_last_q;
      s2_user_q  <= s1_user_q;
      s2_check_q <= s1_check;
    end
  end

  // Decide the frame one beat at a time, first reason found wins
  assign open = s2_start_q || open_q;
  assign numbered = !s2_start_q && numbered_q;
  assign header_pass = !s2_start_q && header_pass_q;
  assign rec_count = s2_start_q ? '0 : rec_count_q;
  assign reason = s2_start_q ? OUT_NONE : reason_q;

  always_comb begin
    found = OUT_NONE;
    push  = 1'b0;
    if (s2_token_q) begin
      if (open_q) begin
        found = OUT_KILL_TIMEOUT;
      end
    end else if (s2_valid_q && open) begin
      if (s2_check_q.early != OUT_NONE) begin
        found = s2_check_q.early;
      end else if (s2_check_q.ip_end && !ip_sum_ok) begin
        found = OUT_DROP_IP_HEADER;
      end else if (s2_check_q.late != OUT_NONE) begin
        found = s2_check_q.late;
      end else if (s2_check_q.over_max) begin
        found = OUT_KILL_MAXLEN;
      end else begin
        if (header_pass && rec_complete && rec_count < rec_total_q) begin
          if (fifo_full) begin
            found = OUT_KILL_OVERFLOW;
          end else begin
            push = 1'b1;
          end
        end
        if (found == OUT_NONE && s2_last_q) begin
          if (s2_check_q.truncated) begin
            found = OUT_KILL_TRUNC;
          end else if (s2_user_q) begin
            found = OUT_KILL_FCS;
          end else if (s2_check_q.udp_check && !udp_sum_ok) begin
            found = OUT_KILL_UDP_CSUM;
          end else begin
            found = OUT_COMMIT;
          end
        end
      end
    end
  end

  // Count a runt as a runt whatever else was found
  always_comb begin
    counted = (reason != OUT_NONE) ? reason : found;
    if (s2_check_q.runt) begin
      counted = OUT_DROP_RUNT;
    end
  end

  assign push_frame = numbered ? frame_q : next_frame_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      numbered_q    <= 1'b0;
      header_pass_q <= 1'b0;
      rec_count_q   <= '0;
      rec_total_q   <= '0;
      reason_q      <= OUT_NONE;
      frame_q       <= '0;
      next_frame_q  <= '0;
    end else if (s2_valid_q || s2_token_q) begin
      open_q      <= open && found == OUT_NONE;
      numbered_q  <= numbered || push;
      rec_count_q <= rec_count + REC_COUNT_W'(push);
      reason_q    <= (reason != OUT_NONE) ? reason : found;
      if (s2_valid_q && open && found == OUT_NONE && s2_check_q.header_done) begin
        header_pass_q <= 1'b1;
        rec_total_q   <= s2_check_q.rec_total;
      end else begin
        header_pass_q <= header_pass;
      end
      if (push && !numbered) begin
        frame_q      <= next_frame_q;
        next_frame_q <= next_frame_q + 1'b1;
      end
    end
  end

  // Queue the record
  always_comb begin
    push_rec.body        = rec_body;
    push_rec.lane        = LANE_W'(LANE);
    push_rec.frame       = push_frame;
    push_rec.frame_first = !numbered;
    push_rec.slice_hash  = rec_slice_hash;
    push_rec.bucket0     = rec_bucket0;
    push_rec.bucket1     = rec_bucket1;
  end

  // Cap the queue at LANE_FIFO_DEPTH records, output pair included, so that overflow kills start at exactly that
  // count
  sng_fifo #(
      .WIDTH     (LANE_REC_W),
      .DEPTH     (LANE_FIFO_DEPTH),
      .RAM_BACKED(1'b1),
      .CAPACITY  (LANE_FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_rec),
      .full     (fifo_full),
      .out_valid(fifo_valid),
      .out_data (fifo_data),
      .out_ready(rec_out.ready),
      .count    (fifo_count)
  );

  assign rec_out.valid = fifo_valid;
  assign rec_out.data  = lane_rec_t'(fifo_data);

  // Send the verdict and count the frame at its end
  always_comb begin
    events_d = '0;
    events_d[EV_PARSE_RECORD] = push;
    if (s2_valid_q && s2_last_q) begin
      events_d[EV_PARSE_FRAME] = 1'b1;
      if (counted != OUT_NONE && counted != OUT_COMMIT) begin
        events_d[outcome_event(counted)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_q       <= '0;
      events_q        <= '0;
    end else begin
      verdict_valid_q <= found != OUT_NONE && (numbered || push);
      verdict_q <= '{
          lane: LANE_W'(LANE),
          frame: push_frame,
          kill: found != OUT_COMMIT,
          reason: outcome_reason(found)
      };
      events_q <= events_d;
    end
  end

  assign verdict.valid = verdict_valid_q;
  assign verdict.data  = verdict_q;
  assign events        = events_q;

endmodule
