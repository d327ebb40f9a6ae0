// Ingress parser header checks

module sng_parser_header
  import sng_pkg::*;
  import sng_ingress_parser_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           lane_enable,
    input  logic                           vlan_required,
    input  logic        [            11:0] vlan_id,
    input  logic        [            15:0] udp_port,
    input  logic        [            15:0] max_frame_bytes,
    input  logic                           beat_valid,
    input  logic                           beat_start,
    input  logic                           beat_last,
    input  logic        [       POS_W-1:0] beat_pos,
    input  logic        [BEAT_BYTES_W-1:0] beat_bytes,
    input  logic        [      AXIS_W-1:0] beat_data,
    input  logic                           next_beat_valid,
    input  logic                           next_beat_start,
    input  logic                           next_beat_last,
    input  logic        [       POS_W-5:0] next_beat_index,
    input  logic        [BEAT_BYTES_W-1:0] next_beat_bytes,
    input  logic        [      AXIS_W-1:0] next_beat_data,
    output beat_check_t                    check,
    output logic        [   HDR_OFF_W-3:0] payload_word,
    output logic        [  BEAT_WORDS-1:0] ip_words,
    output logic        [  BEAT_WORDS-1:0] udp_words,
    output logic        [            16:0] udp_extra
);

  localparam int unsigned LEN_W = 16;
  localparam int unsigned SUM_W = POS_W + 1;
  localparam logic [15:0] VID_MASK = 16'h0fff;
  localparam logic [15:0] FRAG_MASK = 16'h3fff;

  logic                  vlan_tagged_q;
  logic [           3:0] ihl_q;
  logic [     LEN_W-1:0] total_len_q;
  logic [     LEN_W-1:0] udp_len_q;
  logic                  udp_len_known_q;
  logic [     LEN_W-1:0] udp_csum_q;
  logic                  header_seen_q;
  logic [          15:0] udp_port_q;
  logic [          15:0] max_frame_q;
  logic [          15:0] frame_port;
  logic [          15:0] frame_max;

  logic [     POS_W-5:0] beat_index;
  logic [ HDR_OFF_W-1:0] type_at;
  logic [ HDR_OFF_W-1:0] tci_at;
  logic [ HDR_OFF_W-1:0] inner_at;
  logic [ HDR_OFF_W-1:0] ip_off;
  logic [ HDR_OFF_W-1:0] total_len_at;
  logic [ HDR_OFF_W-1:0] frag_at;
  logic [ HDR_OFF_W-1:0] proto_at;
  logic [ HDR_OFF_W-1:0] udp_off;
  logic [ HDR_OFF_W-1:0] port_at;
  logic [ HDR_OFF_W-1:0] udp_len_at;
  logic [ HDR_OFF_W-1:0] udp_csum_at;
  logic [ HDR_OFF_W-1:0] payload_offset;

  logic [          15:0] outer_type;
  logic                  type_here;
  logic                  vlan_tagged;
  logic                  ihl_here;
  logic [           7:0] version_ihl;
  logic [           3:0] ihl;
  logic                  udp_len_here;
  logic [     LEN_W-1:0] udp_len;
  logic                  udp_len_known;
  logic                  csum_here;
  logic [     LEN_W-1:0] udp_csum;
  logic                  header_done;
  logic                  header_seen;
  logic [     SUM_W-1:0] count_after;
  logic [     SUM_W-1:0] datagram_end;
  logic                  tci_here;
  logic                  inner_here;
  logic                  proto_here;
  logic                  frag_here;
  logic                  port_here;
  logic [           7:0] proto;
  logic [          15:0] port;
  logic [          15:0] tci;
  logic [          15:0] inner_type;
  logic [          15:0] frag;
  logic                  lane_off;
  logic                  tag_missing;
  logic                  vid_miss;
  logic                  type_miss;
  logic                  version_bad;
  logic                  proto_miss;
  logic                  fragment;
  logic                  port_miss;
  logic                  length_bad;
  logic                  empty;

  logic                  vlan_tagged_after;
  logic [           3:0] ihl_after;
  logic [     LEN_W-1:0] udp_len_after;
  logic                  udp_len_known_after;
  logic [          15:0] next_outer_type;
  logic                  next_vlan_tagged;
  logic [ HDR_OFF_W-1:0] next_ip_off;
  logic                  next_ihl_here;
  logic [           3:0] next_ihl_field;
  logic [           3:0] next_ihl;
  logic [ HDR_OFF_W-1:0] next_udp_off;
  logic                  next_udp_len_known;
  logic [BEAT_WORDS-1:0] next_ip_words;
  logic [BEAT_WORDS-1:0] next_udp_words;
  logic [          16:0] next_udp_extra;

  // Hold the port filter and length limit for the whole frame
  assign frame_port = beat_start ? udp_port : udp_port_q;
  assign frame_max = beat_start ? max_frame_bytes : max_frame_q;

  // Locate the IPv4 and UDP headers
  assign beat_index = beat_pos[POS_W-1:4];
  assign type_at = HDR_OFF_W'(ETH_TYPE_OFF);
  assign tci_at = HDR_OFF_W'(VLAN_TCI_OFF);
  assign inner_at = HDR_OFF_W'(INNER_TYPE_OFF);
  assign type_here = beat_holds(beat_index, beat_bytes, type_at + 1'b1);
  assign outer_type = beat_word(beat_data, type_at[3:1]);
  assign vlan_tagged = beat_start ? (outer_type == ETH_TYPE_VLAN) : vlan_tagged_q;

  assign ip_off = vlan_tagged ? HDR_OFF_W'(ETH_HDR_BYTES + VLAN_TAG_BYTES) : HDR_OFF_W'(ETH_HDR_BYTES);
  assign total_len_at = ip_off + HDR_OFF_W'(IP_TOTAL_LEN_OFF);
  assign frag_at = ip_off + HDR_OFF_W'(IP_FRAG_OFF);
  assign proto_at = ip_off + HDR_OFF_W'(IP_PROTO_OFF);
  assign ihl_here = beat_holds(beat_index, beat_bytes, ip_off);
  assign version_ihl = beat_byte(beat_data, ip_off[3:0]);
  assign ihl = ihl_here ? version_ihl[3:0] : ihl_q;

  assign udp_off = ip_off + {2'b00, ihl, 2'b00};
  assign port_at = udp_off + HDR_OFF_W'(UDP_PORT_OFF);
  assign udp_len_at = udp_off + HDR_OFF_W'(UDP_LEN_OFF);
  assign udp_csum_at = udp_off + HDR_OFF_W'(UDP_CSUM_OFF);
  assign payload_offset = udp_off + HDR_OFF_W'(UDP_HDR_BYTES);
  assign payload_word = payload_offset[HDR_OFF_W-1:2];

  // Pick up the UDP length and checksum fields
  assign udp_len_here = beat_holds(beat_index, beat_bytes, udp_len_at + 1'b1);
  assign udp_len = udp_len_here ? beat_word(beat_data, udp_len_at[3:1]) : udp_len_q;
  assign udp_len_known = !beat_start && udp_len_known_q;
  assign csum_here = beat_holds(beat_index, beat_bytes, udp_csum_at + 1'b1);
  assign udp_csum = csum_here ? beat_word(beat_data, udp_csum_at[3:1]) : udp_csum_q;
  assign header_done = beat_holds(beat_index, beat_bytes, payload_offset - 1'b1);
  assign header_seen = (!beat_start && header_seen_q) || header_done;

  // Keep the fields for later beats of the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vlan_tagged_q   <= 1'b0;
      ihl_q           <= '0;
      total_len_q     <= '0;
      udp_len_q       <= '0;
      udp_len_known_q <= 1'b0;
      udp_csum_q      <= '0;
      header_seen_q   <= 1'b0;
      udp_port_q      <= '0;
      max_frame_q     <= '0;
    end else if (beat_valid) begin
      udp_port_q      <= frame_port;
      max_frame_q     <= frame_max;
      vlan_tagged_q   <= vlan_tagged;
      ihl_q           <= ihl;
      udp_len_q       <= udp_len;
      udp_len_known_q <= udp_len_known || udp_len_here;
      udp_csum_q      <= udp_csum;
      header_seen_q   <= header_seen;
      if (beat_holds(beat_index, beat_bytes, total_len_at + 1'b1)) begin
        total_len_q <= beat_word(beat_data, total_len_at[3:1]);
      end
    end
  end

  // Find each header fault on the beat that completes its field
  assign tci_here = beat_holds(beat_index, beat_bytes, tci_at + 1'b1);
  assign inner_here = beat_holds(beat_index, beat_bytes, inner_at + 1'b1);
  assign proto_here = beat_holds(beat_index, beat_bytes, proto_at);
  assign frag_here = beat_holds(beat_index, beat_bytes, frag_at + 1'b1);
  assign port_here = beat_holds(beat_index, beat_bytes, port_at + 1'b1);
  assign tci = beat_word(beat_data, tci_at[3:1]);
  assign inner_type = beat_word(beat_data, inner_at[3:1]);
  assign proto = beat_byte(beat_data, proto_at[3:0]);
  assign frag = beat_word(beat_data, frag_at[3:1]);
  assign port = beat_word(beat_data, port_at[3:1]);

  assign lane_off = beat_start && !lane_enable;
  assign tag_missing = type_here && !vlan_tagged && vlan_required;
  assign vid_miss = vlan_tagged && tci_here && (tci & VID_MASK) != 16'(vlan_id);
  assign type_miss = (type_here && !vlan_tagged && outer_type != ETH_TYPE_IPV4)
      || (vlan_tagged && inner_here && inner_type != ETH_TYPE_IPV4);
  assign version_bad = ihl_here && (version_ihl[7:4] != IP_VERSION || version_ihl[3:0] < IP_MIN_IHL);
  assign proto_miss = proto_here && proto != IP_PROTO_UDP;
  assign fragment = frag_here && (frag & FRAG_MASK) != '0;
  assign port_miss = port_here && port != frame_port;
  assign length_bad = udp_len_here && (udp_len[4:0] != 5'(UDP_HDR_BYTES)
      || {1'b0, total_len_q} != {1'b0, udp_len} + {11'd0, ihl, 2'b00});
  assign empty = udp_len_here && udp_len == LEN_W'(UDP_HDR_BYTES);

  // Rank the faults of one beat as the counters list them
  always_comb begin
    check.early = OUT_NONE;
    if (lane_off || tag_missing || vid_miss) begin
      check.early = OUT_DROP_FILTER;
    end else if (type_miss) begin
      check.early = OUT_DROP_TYPE;
    end else if (version_bad) begin
      check.early = OUT_DROP_IP_HEADER;
    end
  end

  assign check.ip_end = beat_holds(beat_index, beat_bytes, udp_off - 1'b1);

  always_comb begin
    check.late = OUT_NONE;
    if (proto_miss) begin
      check.late = OUT_DROP_TYPE;
    end else if (fragment || port_miss) begin
      check.late = OUT_DROP_FILTER;
    end else if (length_bad) begin
      check.late = OUT_KILL_LENGTH;
    end else if (empty) begin
      check.late = OUT_DROP_EMPTY;
    end
  end

  // Length checks
  assign count_after = {1'b0, beat_pos} + SUM_W'(beat_bytes);
  assign datagram_end = SUM_W'(udp_off) + SUM_W'(udp_len) + SUM_W'(FCS_BYTES);

  assign check.header_done = header_done;
  assign check.rec_total = udp_len[LEN_W-1:5];
  assign check.runt = beat_last && count_after < SUM_W'(MIN_FRAME_BYTES);
  assign check.over_max = count_after > SUM_W'(frame_max);
  assign check.truncated = beat_last && (!header_seen || count_after < datagram_end);
  assign check.udp_check = udp_csum != '0;

  // Select the checksummed words a beat early. The checksum adders then start from registers, which keeps the
  // accumulator within the clock period.
  assign vlan_tagged_after = beat_valid ? vlan_tagged : vlan_tagged_q;
  assign ihl_after = beat_valid ? ihl : ihl_q;
  assign udp_len_after = beat_valid ? udp_len : udp_len_q;
  assign udp_len_known_after = beat_valid ? udp_len_known || udp_len_here : udp_len_known_q;

  // Locate the IPv4 and UDP headers on the next beat
  assign next_outer_type = beat_word(next_beat_data, type_at[3:1]);
  assign next_vlan_tagged = next_beat_start ? (next_outer_type == ETH_TYPE_VLAN) : vlan_tagged_after;
  assign next_ip_off = next_vlan_tagged ? HDR_OFF_W'(ETH_HDR_BYTES + VLAN_TAG_BYTES) : HDR_OFF_W'(ETH_HDR_BYTES);
  assign next_ihl_here = beat_holds(next_beat_index, next_beat_bytes, next_ip_off);
  assign next_ihl_field = 4'(beat_byte(next_beat_data, next_ip_off[3:0]));
  assign next_ihl = next_ihl_here ? next_ihl_field : ihl_after;
  assign next_udp_off = next_ip_off + {2'b00, next_ihl, 2'b00};
  assign next_udp_len_known = !next_beat_start && udp_len_known_after;

  // Select the checksummed words of the next beat
  always_comb begin
    for (int unsigned w = 0; w < BEAT_WORDS; w++) begin
      logic [SUM_W-1:0] offset;
      offset = {1'b0, next_beat_index, 3'(w), 1'b0};
      next_ip_words[w] = next_beat_valid && offset >= SUM_W'(next_ip_off) && offset < SUM_W'(next_udp_off);
      next_udp_words[w] = next_beat_valid
          && ((offset >= SUM_W'(next_ip_off) + SUM_W'(IP_ADDR_OFF)
          && offset < SUM_W'(next_ip_off) + SUM_W'(IP_ADDR_END))
          || (offset >= SUM_W'(next_udp_off)
          && (!next_udp_len_known || offset < SUM_W'(next_udp_off) + SUM_W'(udp_len_after))));
    end
  end

  // Add the pseudo-header protocol and length once, on the last beat
  assign next_udp_extra = next_beat_valid && next_beat_last ? 17'(IP_PROTO_UDP) + 17'(udp_len_after) : 17'd0;

  // Register the selection with the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ip_words  <= '0;
      udp_words <= '0;
      udp_extra <= '0;
    end else begin
      ip_words  <= next_ip_words;
      udp_words <= next_udp_words;
      udp_extra <= next_udp_extra;
    end
  end

endmodule
