// Ingress parser types

package sng_ingress_parser_pkg;

  import sng_pkg::*;

  // Beat geometry
  localparam int unsigned BEAT_BYTES = AXIS_KEEP_W;
  localparam int unsigned BEAT_BYTES_W = $clog2(BEAT_BYTES) + 1;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 2;
  localparam int unsigned POS_W = 17;
  localparam int unsigned HDR_OFF_W = 8;
  localparam int unsigned REC_COUNT_W = 11;
  localparam int unsigned REC_KEEP_BYTES = REC_LAST_PRICE_BYTE + 1;

  // Frame layout
  localparam logic [15:0] ETH_TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_TYPE_VLAN = 16'h8100;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [3:0] IP_VERSION = 4'd4;
  localparam logic [3:0] IP_MIN_IHL = 4'd5;
  localparam int unsigned ETH_TYPE_OFF = 12;
  localparam int unsigned VLAN_TCI_OFF = 14;
  localparam int unsigned INNER_TYPE_OFF = 16;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned IP_TOTAL_LEN_OFF = 2;
  localparam int unsigned IP_FRAG_OFF = 6;
  localparam int unsigned IP_PROTO_OFF = 9;
  localparam int unsigned IP_ADDR_OFF = 12;
  localparam int unsigned IP_ADDR_END = 20;
  localparam int unsigned UDP_PORT_OFF = 2;
  localparam int unsigned UDP_LEN_OFF = 4;
  localparam int unsigned UDP_CSUM_OFF = 6;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned MIN_FRAME_BYTES = 64;
  localparam int unsigned FCS_BYTES = 4;

  // Frame outcome, first reason found
  typedef enum logic [3:0] {
    OUT_NONE,
    OUT_COMMIT,
    OUT_DROP_TYPE,
    OUT_DROP_FILTER,
    OUT_DROP_IP_HEADER,
    OUT_DROP_RUNT,
    OUT_DROP_EMPTY,
    OUT_KILL_LENGTH,
    OUT_KILL_TRUNC,
    OUT_KILL_MAXLEN,
    OUT_KILL_UDP_CSUM,
    OUT_KILL_FCS,
    OUT_KILL_TIMEOUT,
    OUT_KILL_OVERFLOW
  } parse_outcome_e;

  // Header and length checks of one beat
  typedef struct packed {
    parse_outcome_e         early;
    logic                   ip_end;
    parse_outcome_e         late;
    logic                   header_done;
    logic [REC_COUNT_W-1:0] rec_total;
    logic                   runt;
    logic                   over_max;
    logic                   truncated;
    logic                   udp_check;
  } beat_check_t;

  function automatic parse_event_e outcome_event(input parse_outcome_e outcome);
    case (outcome)
      OUT_DROP_TYPE:      return EV_PARSE_DROP_TYPE;
      OUT_DROP_FILTER:    return EV_PARSE_DROP_FILTER;
      OUT_DROP_IP_HEADER: return EV_PARSE_DROP_IP_HEADER;
      OUT_DROP_RUNT:      return EV_PARSE_DROP_RUNT;
      OUT_DROP_EMPTY:     return EV_PARSE_DROP_EMPTY;
      OUT_KILL_LENGTH:    return EV_PARSE_KILL_LENGTH;
      OUT_KILL_TRUNC:     return EV_PARSE_KILL_TRUNC;
      OUT_KILL_MAXLEN:    return EV_PARSE_KILL_MAXLEN;
      OUT_KILL_UDP_CSUM:  return EV_PARSE_KILL_UDP_CSUM;
      OUT_KILL_FCS:       return EV_PARSE_KILL_FCS;
      OUT_KILL_TIMEOUT:   return EV_PARSE_KILL_TIMEOUT;
      OUT_KILL_OVERFLOW:  return EV_PARSE_KILL_OVERFLOW;
      default:            return EV_PARSE_COUNT;
    endcase
  endfunction

  function automatic verdict_reason_e outcome_reason(input parse_outcome_e outcome);
    case (outcome)
      OUT_KILL_TRUNC:    return VR_TRUNC;
      OUT_KILL_MAXLEN:   return VR_MAXLEN;
      OUT_KILL_UDP_CSUM: return VR_UDP_CSUM;
      OUT_KILL_FCS:      return VR_FCS;
      OUT_KILL_TIMEOUT:  return VR_TIMEOUT;
      OUT_KILL_OVERFLOW: return VR_OVERFLOW;
      default:           return VR_COMMIT;
    endcase
  endfunction

  // Header field position and extraction on one beat
  function automatic logic beat_holds(input logic [POS_W-5:0] beat_index,
                                      input logic [BEAT_BYTES_W-1:0] beat_bytes,
                                      input logic [HDR_OFF_W-1:0] offset);
    return (beat_index == (POS_W - 4)'(offset[HDR_OFF_W-1:4])) && (BEAT_BYTES_W'(offset[3:0]) < beat_bytes);
  endfunction

  function automatic logic [7:0] beat_byte(input logic [AXIS_W-1:0] data, input logic [3:0] lane);
    return data[8*lane+:8];
  endfunction

  function automatic logic [15:0] beat_word(input logic [AXIS_W-1:0] data, input logic [2:0] word);
    return {data[16*word+:8], data[16*word+8+:8]};
  endfunction

endpackage
