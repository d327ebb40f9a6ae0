// Sunangelo-INAV shared definitions

package sng_pkg;

  // Block sizes
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned VENUES = 2;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned XBAR_PORTS = 8;
  localparam int unsigned XBAR_PORT_W = 3;
  localparam int unsigned BASKETS = 1024;
  localparam int unsigned BASKET_W = 10;
  localparam int unsigned BANK_ROWS = 128;
  localparam int unsigned ROW_W = 7;
  localparam int unsigned LEGS_PER_SLICE = 2560;
  localparam int unsigned LEG_W = 12;
  localparam int unsigned GLEG_W = SLICE_W + LEG_W;
  localparam int unsigned CHANNELS = 64;
  localparam int unsigned CHAN_W = 6;
  localparam int unsigned GCHANNELS = VENUES * CHANNELS;
  localparam int unsigned GCHAN_W = 7;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned EPOCHS = 4;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned FRAME_W = 8;
  localparam int unsigned TAG_FRAME_W = 6;
  localparam int unsigned TAG_W = LANE_W + TAG_FRAME_W;
  localparam int unsigned GAP_EPOCH_W = 16;
  localparam int unsigned LANE_FIFO_DEPTH = 64;
  localparam int unsigned SPEC_ENTRIES = 16;
  localparam int unsigned TRIG_FIFO_DEPTH = 128;
  localparam int unsigned CUCKOO_BUCKETS = 1024;
  localparam int unsigned BUCKET_W = 10;
  localparam int unsigned LIST_ROWS = 6144;
  localparam int unsigned LIST_ROW_W = 13;
  localparam int unsigned LIST_LEN_W = 11;
  localparam int unsigned INDIRECT_ENTRIES = 256;
  localparam int unsigned SLICE_HASH_W = 8;

  // Data widths
  localparam int unsigned AXIS_W = 128;
  localparam int unsigned AXIS_KEEP_W = AXIS_W / 8;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned ID_W = 64;
  localparam int unsigned CHANNEL_W = 16;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned DELTA_W = PRICE_W + 1;
  localparam int unsigned WEIGHT_W = 32;
  localparam int unsigned PROD_W = WEIGHT_W + DELTA_W;
  localparam int unsigned SCALED_W = 64;
  localparam int unsigned ACC_W = 80;
  localparam int unsigned CASH_W = 64;
  localparam int unsigned COV_W = 48;
  localparam int unsigned COV_DELTA_W = WEIGHT_W + 1;
  localparam int unsigned CRIT_W = 16;
  localparam int unsigned SLOT_CNT_W = 6;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned THRESH_W = 64;
  localparam int unsigned TIME_W = 16;

  // Bit 32 of C and S in the channel word
  localparam int unsigned CHAN_WORD_COMMITTED_TOP = 82;
  localparam int unsigned CHAN_WORD_SPECULATIVE_TOP = 83;

  // Currency groups: group 0 is the dollar group, groups 1 to 7 are each bound to one FX leg
  localparam int unsigned FX_GROUPS = 8;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned DOLLAR_GROUP = 0;
  // Rates are in units of 10^-8 dollar, so the dollar group's rate is exactly 10^8
  localparam int unsigned RATE_SCALE = 100_000_000;
  localparam logic signed [PRICE_W-1:0] RATE_ONE = PRICE_W'(RATE_SCALE);
  // A converted group value is a group value times a rate, in units of 10^-12 dollar
  localparam int unsigned CONV_W = 112;
  // Converted basket values Vbid and Vask, and the scaled ETF and threshold terms they are compared with
  localparam int unsigned VALUE_W = 128;

  // Record format: 32 bytes, big-endian on the wire
  localparam int unsigned REC_BYTES = 32;
  localparam int unsigned REC_W = REC_BYTES * 8;
  localparam int unsigned REC_OFF_TYPE = 0;
  localparam int unsigned REC_OFF_FLAGS = 1;
  localparam int unsigned REC_OFF_CHANNEL = 2;
  localparam int unsigned REC_OFF_SEQ = 4;
  localparam int unsigned REC_OFF_ID = 8;
  localparam int unsigned REC_OFF_PX0 = 16;
  localparam int unsigned REC_OFF_PX1 = 20;
  localparam int unsigned REC_OFF_SRC_TIME = 24;
  localparam int unsigned REC_LAST_PRICE_BYTE = 23;

  typedef enum logic [7:0] {
    REC_QUOTE     = 8'd1,
    REC_TRADE     = 8'd2,
    REC_HALT      = 8'd3,
    REC_RESUME    = 8'd4,
    REC_SNAPSHOT  = 8'd5,
    REC_HEARTBEAT = 8'd6
  } rec_type_e;

  // Snapshot flag: the leg is halted at the venue
  localparam int unsigned REC_FLAG_HALTED = 0;

  // Record fields as carried on chip (source time is not kept)
  typedef struct packed {
    logic [7:0]           rtype;
    logic [7:0]           flags;
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0]     seq;
    logic [ID_W-1:0]      id;
    logic [PRICE_W-1:0]   px0;
    logic [PRICE_W-1:0]   px1;
  } rec_body_t;

  // Lane FIFO entry, parser to tracker
  typedef struct packed {
    rec_body_t               body;
    logic [LANE_W-1:0]       lane;
    logic [FRAME_W-1:0]      frame;
    logic                    frame_first;
    logic [SLICE_HASH_W-1:0] slice_hash;
    logic [BUCKET_W-1:0]     bucket0;
    logic [BUCKET_W-1:0]     bucket1;
  } lane_rec_t;

  // Verdict side path. Code 2 is unused, because a length kill is found before a frame can queue a record and
  // take a number.
  typedef enum logic [3:0] {
    VR_COMMIT   = 4'd0,
    VR_FCS      = 4'd1,
    VR_TRUNC    = 4'd3,
    VR_MAXLEN   = 4'd4,
    VR_UDP_CSUM = 4'd5,
    VR_TIMEOUT  = 4'd6,
    VR_OVERFLOW = 4'd7
  } verdict_reason_e;

  typedef struct packed {
    logic [LANE_W-1:0]  lane;
    logic [FRAME_W-1:0] frame;
    logic               kill;
    verdict_reason_e    reason;
  } verdict_t;

  // Speculation slots
  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_SPEC   = 2'd1,
    SLOT_COMMIT = 2'd2,
    SLOT_KILL   = 2'd3
  } slot_state_e;

  // Ordering attributes that travel with a record, a walk and an update
  typedef struct packed {
    logic               spec;
    logic [SLOT_W-1:0]  slot;
    logic [EPOCH_W-1:0] epoch;
    logic [TAG_W-1:0]   tag;
  } order_t;

  // Scrub capture mark: the walk was formed after its leg was read by the open pass
  typedef struct packed {
    logic              valid;
    logic [PASS_W-1:0] pass;
  } mark_t;

  // Tracker to slice
  typedef struct packed {
    rec_body_t              body;
    logic [VENUES-1:0]      venue_onehot;
    logic [BUCKET_W-1:0]    bucket0;
    logic [BUCKET_W-1:0]    bucket1;
    logic [GAP_EPOCH_W-1:0] gap_epoch;
    order_t                 order;
  } slice_rec_t;

  // Symbol lookup to leg state
  typedef struct packed {
    logic                   lost;
    rec_body_t              body;
    logic [VENUES-1:0]      venue_onehot;
    logic [GAP_EPOCH_W-1:0] gap_epoch;
    order_t                 order;
    logic [LEG_W-1:0]       leg;
  } leg_rec_t;

  // Gap epoch of a channel, broadcast from the tracker to the slices when a gap is declared
  typedef struct packed {
    logic [GCHAN_W-1:0]     channel;
    logic [GAP_EPOCH_W-1:0] epoch;
  } gap_note_t;

  // Walks
  typedef enum logic [1:0] {
    WALK_TICK   = 2'd0,
    WALK_UNDO   = 2'd1,
    WALK_STATUS = 2'd2,
    WALK_BASIS  = 2'd3
  } walk_kind_e;

  typedef enum logic [1:0] {
    FRESH_SAME = 2'd0,
    FRESH_GAIN = 2'd1,
    FRESH_LOSS = 2'd2
  } fresh_change_e;

  typedef struct packed {
    logic [LIST_ROW_W-1:0] row;
    logic [LIST_LEN_W-1:0] count;
  } list_ptr_t;

  typedef struct packed {
    walk_kind_e                kind;
    logic [LEG_W-1:0]          leg;
    list_ptr_t [1:0]           list;
    logic signed [DELTA_W-1:0] d_bid;
    logic signed [DELTA_W-1:0] d_ask;
    logic signed [PRICE_W-1:0] etf_bid;
    logic signed [PRICE_W-1:0] etf_ask;
    fresh_change_e             fresh;
    order_t                    order;
    logic                      slot_first;
    mark_t                     mark;
  } walk_t;

  // Membership list entry and row. An FX entry sets its group's rates, and is critical and adds no coverage, as the
  // ETF entry does. Kind 3 is never stored.
  typedef enum logic [1:0] {
    ENTRY_NORMAL = 2'd0,
    ENTRY_ETF    = 2'd1,
    ENTRY_FX     = 2'd2
  } entry_kind_e;

  typedef struct packed {
    logic [GROUP_W-1:0]         group;
    logic [BASKET_W-1:0]        basket;
    logic signed [WEIGHT_W-1:0] weight;
    logic                       critical;
    entry_kind_e                kind;
  } list_entry_t;

  localparam int unsigned LIST_ENTRY_W = $bits(list_entry_t);

  typedef list_entry_t [1:0] list_row_t;

  // Fan-out engine to bank, through the crossbar
  // A basis update moves prices like a tick but belongs to no frame, so it never fires
  typedef enum logic [2:0] {
    UPD_TICK   = 3'd0,
    UPD_UNDO   = 3'd1,
    UPD_STATUS = 3'd2,
    UPD_FIX    = 3'd3,
    UPD_BASIS  = 3'd4
  } upd_kind_e;

  // An ETF or FX update carries its new prices or rates in the raw fields, and the scaled ETF prices in the
  // products
  typedef struct packed {
    upd_kind_e                     kind;
    logic [BASKET_W-1:0]           basket;
    entry_kind_e                   entry;
    logic [GROUP_W-1:0]            group;
    logic signed [PROD_W-1:0]      prod_bid;
    logic signed [PROD_W-1:0]      prod_ask;
    logic signed [PRICE_W-1:0]     raw_bid;
    logic signed [PRICE_W-1:0]     raw_ask;
    logic signed [COV_DELTA_W-1:0] cov;
    logic signed [1:0]             crit;
    order_t                        order;
    logic                          slot_first;
    mark_t                         mark;
  } upd_t;

  // Values of one currency group of a basket, carry-save, and its rates. The dollar group's rates read as RATE_ONE.
  typedef struct packed {
    logic [ACC_W-1:0]          bid_sum;
    logic [ACC_W-1:0]          bid_carry;
    logic [ACC_W-1:0]          ask_sum;
    logic [ACC_W-1:0]          ask_carry;
    logic signed [PRICE_W-1:0] rate_bid;
    logic signed [PRICE_W-1:0] rate_ask;
  } group_row_t;

  localparam int unsigned GROUP_ROW_W = $bits(group_row_t);

  // Bank to resolver, one per applied update and one per group that a pass check or a host write changed.
  // Refresh-only evaluations update the resolver's product cache and neither fire nor change arming; a change of
  // several groups sends all but its last evaluation that way. Clear-groups sets every other group's cached value
  // to 0 (host row write).
  typedef struct packed {
    upd_kind_e                  kind;
    logic [BASKET_W-1:0]        basket;
    logic [GROUP_W-1:0]         group;
    logic                       refresh_only;
    logic                       clear_groups;
    group_row_t                 values;
    logic signed [SCALED_W-1:0] etf_scaled_bid;
    logic signed [SCALED_W-1:0] etf_scaled_ask;
    logic signed [PRICE_W-1:0]  etf_raw_bid;
    logic signed [PRICE_W-1:0]  etf_raw_ask;
    logic [COV_W-1:0]           coverage;
    logic signed [CRIT_W-1:0]   bad_critical;
    logic [SLOTS-1:0]           slot_mask;
    logic [SLOTS-1:0]           slot_pending;
    logic                       rebuilding;
    order_t                     order;
  } eval_t;

  // Output messages
  typedef enum logic [1:0] {
    MSG_TRIGGER = 2'd0,
    MSG_COMMIT  = 2'd1,
    MSG_KILL    = 2'd2
  } msg_kind_e;

  typedef enum logic {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } side_e;

  typedef struct packed {
    msg_kind_e                 kind;
    logic [TAG_W-1:0]          tag;
    logic [BASKET_W-1:0]       basket;
    side_e                     side;
    logic [10:0]               reserved;
    logic signed [PRICE_W-1:0] price;
  } trig_msg_t;

  localparam int unsigned TRIG_W = $bits(trig_msg_t);

  // Vbid and Vask are the converted basket values in units of 10^-12 dollar, sign-extended
  typedef struct packed {
    logic [5:0]                 reserved_basket;
    logic [BASKET_W-1:0]        basket;
    logic [15:0]                flags;
    logic [COV_W-1:0]           coverage;
    logic [47:0]                reserved;
    logic signed [VALUE_W-1:0]  v_bid;
    logic signed [VALUE_W-1:0]  v_ask;
  } nav_msg_t;

  localparam int unsigned NAV_W = $bits(nav_msg_t);

  // NAV message flags
  localparam int unsigned NAV_FLAG_CRIT_OK = 0;
  localparam int unsigned NAV_FLAG_REBUILDING = 1;
  localparam int unsigned NAV_FLAG_SPECULATIVE = 2;

  // Host table access, register block to a unit
  localparam int unsigned HOST_ADDR_W = 16;
  localparam int unsigned HOST_DATA_W = 192;

  typedef enum logic [1:0] {
    HOST_READ   = 2'd0,
    HOST_WRITE  = 2'd1,
    HOST_INSERT = 2'd2,
    HOST_DELETE = 2'd3
  } host_op_e;

  // Bits of a stored code word that a host write flips, armed by ECC_INJECT
  localparam int unsigned ECC_BIT_W = 8;

  typedef struct packed {
    logic                 valid;
    logic                 two;
    logic [ECC_BIT_W-1:0] bit0;
    logic [ECC_BIT_W-1:0] bit1;
  } ecc_flip_t;

  // Mask of the flipped bits. A bit named twice is flipped twice, so it keeps its value.
  localparam int unsigned ECC_FLIP_W = 1 << ECC_BIT_W;

  function automatic logic [ECC_FLIP_W-1:0] ecc_flip_mask(input ecc_flip_t flip);
    logic [ECC_FLIP_W-1:0] mask;
    mask = '0;
    if (flip.valid) begin
      mask[flip.bit0] = 1'b1;
      if (flip.two) begin
        mask[flip.bit1] = !mask[flip.bit1];
      end
    end
    return mask;
  endfunction

  // New fields go in front, so that the bit positions of the older ones stay as they were
  typedef struct packed {
    ecc_flip_t              flip;
    host_op_e               op;
    logic [3:0]             table_sel;
    logic [HOST_ADDR_W-1:0] addr;
    logic [HOST_DATA_W-1:0] wdata;
  } host_req_t;

  typedef struct packed {
    logic                   ecc_error;
    logic                   error;
    logic [HOST_DATA_W-1:0] rdata;
  } host_rsp_t;

  // Host-loaded table words
  typedef enum logic [3:0] {
    TBL_SYMBOL       = 4'd0,
    TBL_LEG_CONFIG   = 4'd1,
    TBL_LEG_STATE    = 4'd2,
    TBL_LIST0        = 4'd3,
    TBL_LIST1        = 4'd4,
    TBL_BASKET       = 4'd5,
    TBL_BASKET_INIT  = 4'd6,
    TBL_SCRUB_LIST0  = 4'd7,
    TBL_SCRUB_LIST1  = 4'd8,
    TBL_SCRUB_BASKET = 4'd9,
    TBL_INDIRECT     = 4'd10,
    TBL_CHANNEL      = 4'd11,
    TBL_LEG_BASIS    = 4'd12
  } table_e;

  typedef struct packed {
    logic               venue;
    logic [CHAN_W-1:0]  channel;
    logic [PRICE_W-1:0] band;
    logic [TIME_W-1:0]  stale_limit;
    list_ptr_t [1:0]    list;
  } leg_cfg_t;

  typedef struct packed {
    logic                       enable;
    logic signed [THRESH_W-1:0] buy_threshold;
    logic signed [THRESH_W-1:0] sell_threshold;
    logic [COV_W-1:0]           coverage_threshold;
  } basket_cfg_t;

  localparam int unsigned SCRUB_ENTRIES = 40960;
  localparam int unsigned SCRUB_ADDR_W = 16;
  localparam int unsigned SCRUB_LEN_W = 14;

  typedef struct packed {
    logic [GROUP_W-1:0]         group;
    logic [GLEG_W-1:0]          leg;
    logic signed [WEIGHT_W-1:0] weight;
    logic                       critical;
    entry_kind_e                kind;
  } scrub_entry_t;

  typedef struct packed {
    logic signed [CASH_W-1:0] cash;
    logic [SCRUB_ADDR_W-1:0]  first;
    logic [SCRUB_LEN_W-1:0]   count;
  } scrub_basket_t;

  // Static configuration from the register block
  typedef struct packed {
    logic [15:0]            patrol_interval;
    logic [LANES-1:0]       lane_enable;
    logic [LANES-1:0]       vlan_required;
    logic [LANES-1:0][11:0] vlan_id;
    logic [LANES-1:0][15:0] udp_port;
    logic [15:0]            max_frame_bytes;
    logic [15:0]            frame_timeout;
    logic [15:0]            gap_hold;
    logic [ID_W-1:0]        hash_seed;
    logic [15:0]            time_prescale;
    logic                   trigger_enable;
    logic                   swap_start;
    logic                   scrub_enable;
    logic [15:0]            scrub_interval;
    logic                   publish_enable;
    logic [15:0]            publish_interval;
  } cfg_t;

  // Row of an accumulator bank. The NAV values of every group sit in the bank's group memory.
  typedef struct packed {
    logic signed [SCALED_W-1:0]       etf_scaled_bid;
    logic signed [SCALED_W-1:0]       etf_scaled_ask;
    logic signed [PRICE_W-1:0]        etf_raw_bid;
    logic signed [PRICE_W-1:0]        etf_raw_ask;
    logic [COV_W-1:0]                 coverage;
    logic signed [CRIT_W-1:0]         bad_critical;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] slot_count;
  } acc_row_t;

  // Background port of a bank
  typedef enum logic {
    BG_READ = 1'b0,
    BG_INIT = 1'b1
  } bg_op_e;

  // A read returns the row and one group's values and rates
  typedef struct packed {
    bg_op_e                   op;
    logic [ROW_W-1:0]         row;
    logic [GROUP_W-1:0]       group;
    logic signed [CASH_W-1:0] cash;
    logic signed [CRIT_W-1:0] bad_critical;
    logic                     rebuilding;
  } bg_req_t;

  typedef struct packed {
    acc_row_t         row;
    group_row_t       group;
    logic [SLOTS-1:0] slot_mask;
    logic             rebuilding;
  } bg_rsp_t;

  // Scrub pass commands to a bank, applied in its update pipeline
  typedef enum logic [1:0] {
    FIX_OPEN  = 2'd0,
    FIX_CHECK = 2'd1,
    FIX_ABORT = 2'd2
  } fix_op_e;

  // Recomputed values and rates of one group
  typedef struct packed {
    logic [ACC_W-1:0]          nav_bid;
    logic [ACC_W-1:0]          nav_ask;
    logic signed [PRICE_W-1:0] rate_bid;
    logic signed [PRICE_W-1:0] rate_ask;
  } fix_group_t;

  // FIX_OPEN names the pass basket, clears the capture row and, for a swap, sets rebuilding.
  // FIX_CHECK carries the recomputed row and groups, which the bank compares with its own plus the capture row.
  typedef struct packed {
    fix_op_e                          op;
    logic [BASKET_W-1:0]              basket;
    logic [PASS_W-1:0]                pass;
    logic                             swap;
    fix_group_t [FX_GROUPS-1:0]       groups;
    logic [COV_W-1:0]                 coverage;
    logic signed [CRIT_W-1:0]         bad_critical;
    logic signed [SCALED_W-1:0]       etf_scaled_bid;
    logic signed [SCALED_W-1:0]       etf_scaled_ask;
    logic signed [PRICE_W-1:0]        etf_raw_bid;
    logic signed [PRICE_W-1:0]        etf_raw_ask;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] slot_count;
  } fix_t;

  // Bank answer, one per command once it has been applied. Rebuild is set on an open of a rebuilding basket and on a
  // check that rebuilt the row.
  typedef struct packed {
    logic    rebuild;
    fix_op_e op;
    logic    mismatch;
  } fix_done_t;

  // Leg view returned by a scrub read: the newest values, speculative ones included
  typedef struct packed {
    logic                      ecc_bad;
    logic signed [PRICE_W-1:0] bid;
    logic signed [PRICE_W-1:0] ask;
    logic                      counted_fresh;
    logic                      speculative;
    logic [SLOT_W-1:0]         slot;
  } leg_view_t;

  // Event pulses, one counter each in the register block
  typedef enum int unsigned {
    EV_PARSE_FRAME,
    EV_PARSE_RECORD,
    EV_PARSE_DROP_TYPE,
    EV_PARSE_DROP_FILTER,
    EV_PARSE_DROP_IP_HEADER,
    EV_PARSE_DROP_RUNT,
    EV_PARSE_DROP_EMPTY,
    EV_PARSE_KILL_LENGTH,
    EV_PARSE_KILL_TRUNC,
    EV_PARSE_KILL_MAXLEN,
    EV_PARSE_KILL_UDP_CSUM,
    EV_PARSE_KILL_FCS,
    EV_PARSE_KILL_TIMEOUT,
    EV_PARSE_KILL_OVERFLOW,
    EV_PARSE_COUNT
  } parse_event_e;

  typedef enum int unsigned {
    EV_TRACK_APPLIED,
    EV_TRACK_DUPLICATE,
    EV_TRACK_KILLED,
    EV_TRACK_BAD_CHANNEL,
    EV_TRACK_BAD_TYPE,
    EV_TRACK_HEARTBEAT,
    EV_TRACK_GAP,
    EV_TRACK_COUNT
  } track_event_e;

  typedef enum int unsigned {
    EV_SLICE_LOOKUP_MISS,
    EV_SLICE_INSERT_FAIL,
    EV_SLICE_CHANNEL,
    EV_SLICE_SUSPECT,
    EV_SLICE_ZERO,
    EV_SLICE_CROSSED,
    EV_SLICE_BAND,
    EV_SLICE_NO_REFERENCE,
    EV_SLICE_KILLED,
    EV_SLICE_STALE,
    EV_SLICE_UNDO,
    EV_SLICE_ECC_DROP,
    EV_SLICE_RANGE,
    EV_SLICE_COUNT
  } slice_event_e;

  typedef enum int unsigned {
    EV_OUT_TRIGGER,
    EV_OUT_COMMIT,
    EV_OUT_KILL,
    EV_OUT_BLOCKED,
    EV_OUT_COUNT
  } out_event_e;

  typedef enum int unsigned {
    EV_SCRUB_PASS,
    EV_SCRUB_CORRECT,
    EV_SCRUB_RETRY,
    EV_SCRUB_SWAP,
    EV_SCRUB_ORDER,
    EV_SCRUB_FX_LIST,
    EV_SCRUB_COUNT
  } scrub_event_e;

  // Bits of the drain feedback that each unit sends to the frame controller
  localparam int unsigned SWEEP_TOKEN_W = 2;

  // ECC: extended Hamming SECDED over each protected word
  // Check bit j sits at code position 2^j and data bits fill the other positions from 3 upwards. A stored code word
  // holds the data in its low bits, then the check bits, then the overall parity bit.
  function automatic int unsigned ecc_check_w(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r;
  endfunction

  function automatic int unsigned ecc_code_w(input int unsigned data_w);
    return data_w + ecc_check_w(data_w) + 1;
  endfunction

  // Protected words and their code widths
  localparam int unsigned SYM_SLOT_W = 1 + LEG_W + ID_W;
  localparam int unsigned LEG_STATE_DATA_W = 166;
  localparam int unsigned LEG_CFG_DATA_W = $bits(leg_cfg_t);
  localparam int unsigned SCRUB_ENTRY_W = $bits(scrub_entry_t);
  localparam int unsigned SCRUB_BASKET_W = $bits(scrub_basket_t);
  localparam int unsigned LIST_CODE_W = ecc_code_w(LIST_ENTRY_W);
  localparam int unsigned LEG_WORD_CODE_W = ecc_code_w(LEG_STATE_DATA_W);
  localparam int unsigned LEG_CFG_CODE_W = ecc_code_w(LEG_CFG_DATA_W);
  localparam int unsigned SYM_SLOT_CODE_W = ecc_code_w(SYM_SLOT_W);
  localparam int unsigned SCRUB_ENTRY_CODE_W = ecc_code_w(SCRUB_ENTRY_W);
  localparam int unsigned SCRUB_BASKET_CODE_W = ecc_code_w(SCRUB_BASKET_W);
  // Basis of a leg, signed, in price units. Its code word shares the leg configuration's RAM row.
  localparam int unsigned LEG_BASIS_W = PRICE_W;
  localparam int unsigned LEG_BASIS_CODE_W = ecc_code_w(LEG_BASIS_W);

  // Memory codes of the ECC counters and logs
  typedef enum logic [2:0] {
    ECC_MEM_LIST         = 3'd0,
    ECC_MEM_LEG_STATE    = 3'd1,
    ECC_MEM_LEG_CONFIG   = 3'd2,
    ECC_MEM_SYMBOL       = 3'd3,
    ECC_MEM_SCRUB_LIST   = 3'd4,
    ECC_MEM_SCRUB_BASKET = 3'd5,
    ECC_MEM_LEG_BASIS    = 3'd6
  } ecc_mem_e;

  localparam int unsigned ECC_MEMS = 7;
  localparam int unsigned ECC_ADDR_W = 16;

  // One error found by a reader, reported to the register block. An uncorrectable error marked count-only is
  // counted and logged but never sets the sticky ECC status.
  typedef struct packed {
    logic                  valid;
    logic                  count_only;
    logic                  uncorrectable;
    ecc_mem_e              mem;
    logic                  set;
    logic [SLICE_W-1:0]    slice;
    logic [ECC_ADDR_W-1:0] addr;
  } ecc_report_t;

  // Errors a unit can report in one cycle
  localparam int unsigned ECC_REPORTS = 4;

  // Units that report ECC errors, in the order of the register block's array
  localparam int unsigned ECC_UNITS = 3 * SLICES + 1;
  localparam int unsigned EU_LOOKUP = 0;
  localparam int unsigned EU_LEG = SLICES;
  localparam int unsigned EU_FANOUT = 2 * SLICES;
  localparam int unsigned EU_SCRUB = 3 * SLICES;

  // Gap request of a slice that lost a record to an uncorrectable word
  typedef struct packed {
    logic              venue;
    logic [CHAN_W-1:0] channel;
    logic [LANE_W-1:0] lane;
  } ecc_gap_t;

  // Patrol: a forced port slot after this many cycles of waiting
  localparam int unsigned PATROL_WAIT = 64;

  function automatic logic [BANK_W-1:0] basket_bank(input logic [BASKET_W-1:0] basket);
    return basket[BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] basket_row(input logic [BASKET_W-1:0] basket);
    return basket[BASKET_W-1:BANK_W];
  endfunction

endpackage
