/* Sunangelo-INAV registers */

#ifndef SNG_REGS_H
#define SNG_REGS_H

#define SNG_ID_VALUE 0x534E4704u

/* Register offsets */
#define SNG_ID               0x0000u
#define SNG_BUILD            0x0004u
#define SNG_STATUS           0x0008u
#define SNG_CTRL             0x000Cu
#define SNG_LANE_CTRL        0x0010u
#define SNG_MAX_FRAME        0x0014u
#define SNG_FRAME_TIMEOUT    0x0018u
#define SNG_GAP_HOLD         0x001Cu
#define SNG_LANE_FILTER(n)   (0x0020u + 4u * (n))
#define SNG_HASH_SEED_LO     0x0030u
#define SNG_HASH_SEED_HI     0x0034u
#define SNG_TIME_PRESCALE    0x0038u
#define SNG_SCRUB_INTERVAL   0x003Cu
#define SNG_PUBLISH_INTERVAL 0x0040u
#define SNG_SCRUB_STATUS     0x0044u
#define SNG_IRQ_STATUS       0x0050u
#define SNG_IRQ_ENABLE       0x0054u
#define SNG_IRQ_PENDING      0x0058u
#define SNG_COUNTER_CLEAR    0x0060u
#define SNG_TBL_CMD          0x0080u
#define SNG_TBL_STATUS       0x0084u
#define SNG_TBL_DATA(k)      (0x0090u + 4u * (k))
#define SNG_TBL_DATA_WORDS   6u
#define SNG_ECC_STATUS       0x0100u
#define SNG_PATROL_INTERVAL  0x0104u
#define SNG_ECC_INJECT       0x0108u
#define SNG_ECC_CORR_LOG     0x010Cu
#define SNG_ECC_UNCORR_LOG   0x0110u

/* BUILD */
#define SNG_BUILD_NAV_PUB (1u << 0)
#define SNG_BUILD_SHADOW  (1u << 1)

/* STATUS */
#define SNG_STATUS_INIT_DONE   (1u << 0)
#define SNG_STATUS_SWAP_ACTIVE (1u << 1)

/* SCRUB_STATUS */
#define SNG_SCRUB_STATUS_BASKET_SHIFT 0
#define SNG_SCRUB_STATUS_BASKET_MASK  0x000003FFu
#define SNG_SCRUB_STATUS_PASS_OPEN    (1u << 16)
#define SNG_SCRUB_STATUS_SWAPPING     (1u << 17)

/* CTRL */
#define SNG_CTRL_TRIGGER_ENABLE (1u << 0)
#define SNG_CTRL_SCRUB_ENABLE   (1u << 1)
#define SNG_CTRL_PUBLISH_ENABLE (1u << 2)
#define SNG_CTRL_SWAP_START     (1u << 8)

/* LANE_CTRL, one bit per lane */
#define SNG_LANE_CTRL_LANE_ENABLE_SHIFT   0
#define SNG_LANE_CTRL_LANE_ENABLE_MASK    0x0000000Fu
#define SNG_LANE_CTRL_VLAN_REQUIRED_SHIFT 8
#define SNG_LANE_CTRL_VLAN_REQUIRED_MASK  0x00000F00u

/* LANE_FILTER */
#define SNG_LANE_FILTER_UDP_PORT_SHIFT 0
#define SNG_LANE_FILTER_UDP_PORT_MASK  0x0000FFFFu
#define SNG_LANE_FILTER_VLAN_ID_SHIFT  16
#define SNG_LANE_FILTER_VLAN_ID_MASK   0x0FFF0000u

/* Sixteen-bit value registers */
#define SNG_VALUE16_MASK 0x0000FFFFu

/* Reset values */
#define SNG_MAX_FRAME_RESET     1522u
#define SNG_FRAME_TIMEOUT_RESET 1024u
#define SNG_GAP_HOLD_RESET      64u
#define SNG_TIME_PRESCALE_RESET 319u

/* Interrupt sources */
#define SNG_IRQ_GAP           (1u << 0)
#define SNG_IRQ_SCRUB_CORRECT (1u << 1)
#define SNG_IRQ_SWAP_DONE     (1u << 2)
#define SNG_IRQ_INSERT_FAIL   (1u << 3)
#define SNG_IRQ_FRAME_KILL    (1u << 4)
#define SNG_IRQ_TABLE_DONE    (1u << 5)
#define SNG_IRQ_ECC_CORRECTED     (1u << 6)
#define SNG_IRQ_ECC_UNCORRECTABLE (1u << 7)
#define SNG_IRQ_ALL           0x000000FFu

/* COUNTER_CLEAR */
#define SNG_COUNTER_CLEAR_ALL (1u << 0)

/* TBL_CMD */
#define SNG_TBL_CMD_ADDR_SHIFT  0
#define SNG_TBL_CMD_ADDR_MASK   0x0000FFFFu
#define SNG_TBL_CMD_TABLE_SHIFT 16
#define SNG_TBL_CMD_TABLE_MASK  0x000F0000u
#define SNG_TBL_CMD_OP_SHIFT    20
#define SNG_TBL_CMD_OP_MASK     0x00300000u
#define SNG_TBL_CMD_SLICE_SHIFT 24
#define SNG_TBL_CMD_SLICE_MASK  0x03000000u
#define SNG_TBL_CMD_WORD(table, op, slice, addr)                                          \
  ((((unsigned)(addr) << SNG_TBL_CMD_ADDR_SHIFT) & SNG_TBL_CMD_ADDR_MASK) |          \
   (((unsigned)(table) << SNG_TBL_CMD_TABLE_SHIFT) & SNG_TBL_CMD_TABLE_MASK) |       \
   (((unsigned)(op) << SNG_TBL_CMD_OP_SHIFT) & SNG_TBL_CMD_OP_MASK) |                \
   (((unsigned)(slice) << SNG_TBL_CMD_SLICE_SHIFT) & SNG_TBL_CMD_SLICE_MASK))

/* TBL_STATUS */
#define SNG_TBL_STATUS_BUSY    (1u << 0)
#define SNG_TBL_STATUS_ERROR   (1u << 1)
#define SNG_TBL_STATUS_IGNORED (1u << 2)
#define SNG_TBL_STATUS_TIMEOUT (1u << 3)
#define SNG_TBL_STATUS_ECC_ERROR (1u << 4)

/* ECC_STATUS, write 1 to clear */
#define SNG_ECC_STATUS_UNCORRECTABLE (1u << 0)

/* ECC_INJECT */
#define SNG_ECC_INJECT_BIT0_SHIFT  0
#define SNG_ECC_INJECT_BIT0_MASK   0x000000FFu
#define SNG_ECC_INJECT_BIT1_SHIFT  8
#define SNG_ECC_INJECT_BIT1_MASK   0x0000FF00u
#define SNG_ECC_INJECT_TWO         (1u << 16)
#define SNG_ECC_INJECT_TABLE_SHIFT 20
#define SNG_ECC_INJECT_TABLE_MASK  0x00F00000u
#define SNG_ECC_INJECT_ARMED       (1u << 31)
#define SNG_ECC_INJECT_ONE(table, bit0)                                                        \
  (SNG_ECC_INJECT_ARMED | (((unsigned)(table) << SNG_ECC_INJECT_TABLE_SHIFT) & SNG_ECC_INJECT_TABLE_MASK) | \
   (((unsigned)(bit0) << SNG_ECC_INJECT_BIT0_SHIFT) & SNG_ECC_INJECT_BIT0_MASK))
#define SNG_ECC_INJECT_TWO_BITS(table, bit0, bit1)                                    \
  (SNG_ECC_INJECT_ONE(table, bit0) | SNG_ECC_INJECT_TWO |                             \
   (((unsigned)(bit1) << SNG_ECC_INJECT_BIT1_SHIFT) & SNG_ECC_INJECT_BIT1_MASK))

/* ECC_CORR_LOG and ECC_UNCORR_LOG */
#define SNG_ECC_LOG_ADDR_SHIFT   0
#define SNG_ECC_LOG_ADDR_MASK    0x0000FFFFu
#define SNG_ECC_LOG_SLICE_SHIFT  16
#define SNG_ECC_LOG_SLICE_MASK   0x00030000u
#define SNG_ECC_LOG_SET          (1u << 18)
#define SNG_ECC_LOG_MEMORY_SHIFT 20
#define SNG_ECC_LOG_MEMORY_MASK  0x00700000u
#define SNG_ECC_LOG_VALID        (1u << 31)

/* Memory codes of the ECC logs and counters */
#define SNG_ECC_MEM_LIST         0u
#define SNG_ECC_MEM_LEG_STATE    1u
#define SNG_ECC_MEM_LEG_CONFIG   2u
#define SNG_ECC_MEM_SYMBOL       3u
#define SNG_ECC_MEM_SCRUB_LIST   4u
#define SNG_ECC_MEM_SCRUB_BASKET 5u
#define SNG_ECC_MEM_LEG_BASIS    6u
#define SNG_ECC_MEMS             7u

/* Table codes */
#define SNG_TBL_SYMBOL       0u
#define SNG_TBL_LEG_CONFIG   1u
#define SNG_TBL_LEG_STATE    2u
#define SNG_TBL_LIST0        3u
#define SNG_TBL_LIST1        4u
#define SNG_TBL_BASKET       5u
#define SNG_TBL_BASKET_INIT  6u
#define SNG_TBL_SCRUB_LIST0  7u
#define SNG_TBL_SCRUB_LIST1  8u
#define SNG_TBL_SCRUB_BASKET 9u
#define SNG_TBL_INDIRECT     10u
#define SNG_TBL_CHANNEL      11u
#define SNG_TBL_LEG_BASIS    12u

/* Operations */
#define SNG_OP_READ   0u
#define SNG_OP_WRITE  1u
#define SNG_OP_INSERT 2u
#define SNG_OP_DELETE 3u

/* Table sizes */
#define SNG_LEGS_PER_SLICE   2560u
#define SNG_LIST_ROWS        6144u
#define SNG_BASKETS          1024u
#define SNG_SCRUB_ENTRIES    40960u
#define SNG_INDIRECT_ENTRIES 256u
#define SNG_CHANNELS         64u

/* Symbol table address and words; a write stores bits 76:0 as the whole place and takes bit 15 clear */
#define SNG_SYMBOL_BY_ID         (1u << 15)
#define SNG_SYMBOL_ADDR(way, bucket, slot) \
  ((((unsigned)(way) & 1u) << 11) | (((unsigned)(bucket) & 0x3FFu) << 1) | ((unsigned)(slot) & 1u))
#define SNG_SYMBOL_ID_LSB        0
#define SNG_SYMBOL_LEG_LSB       64
#define SNG_SYMBOL_LEG_WIDTH     12
#define SNG_SYMBOL_VALID_BIT     76
#define SNG_SYMBOL_PLACE_LSB     77
#define SNG_SYMBOL_PLACE_WIDTH   12
#define SNG_SYMBOL_MOVES_LSB     89
#define SNG_SYMBOL_MOVES_WIDTH   6
#define SNG_SYMBOL_EXISTED_BIT   95

/* Leg configuration word (leg_cfg_t) */
#define SNG_LEG_CFG_LIST0_COUNT_LSB   0
#define SNG_LEG_CFG_LIST0_ROW_LSB     11
#define SNG_LEG_CFG_LIST1_COUNT_LSB   24
#define SNG_LEG_CFG_LIST1_ROW_LSB     35
#define SNG_LEG_CFG_LIST_COUNT_WIDTH  11
#define SNG_LEG_CFG_LIST_ROW_WIDTH    13
#define SNG_LEG_CFG_STALE_LIMIT_LSB   48
#define SNG_LEG_CFG_STALE_LIMIT_WIDTH 16
#define SNG_LEG_CFG_BAND_LSB          64
#define SNG_LEG_CFG_BAND_WIDTH        32
#define SNG_LEG_CFG_CHANNEL_LSB       96
#define SNG_LEG_CFG_CHANNEL_WIDTH     6
#define SNG_LEG_CFG_VENUE_BIT         102

/* Leg state word */
#define SNG_LEG_STATE_BID_LSB         0
#define SNG_LEG_STATE_ASK_LSB         32
#define SNG_LEG_STATE_LAST_LSB        64
#define SNG_LEG_STATE_REFERENCE_LSB   96
#define SNG_LEG_STATE_TIME_LSB        128
#define SNG_LEG_STATE_TIME_WIDTH      16
#define SNG_LEG_STATE_STAMP_LSB       144
#define SNG_LEG_STATE_STAMP_WIDTH     16
#define SNG_LEG_STATE_HAS_PRICE_BIT   160
#define SNG_LEG_STATE_REF_VALID_BIT   161
#define SNG_LEG_STATE_HALTED_BIT      162
#define SNG_LEG_STATE_REJECTED_BIT    163
#define SNG_LEG_STATE_STALE_BIT       164
#define SNG_LEG_STATE_COUNTED_BIT     165
#define SNG_LEG_STATE_SPECULATIVE_BIT 166
#define SNG_LEG_STATE_WRITE_ALL_BIT   191

/* Leg basis word, signed, in price units */
#define SNG_LEG_BASIS_LSB   0
#define SNG_LEG_BASIS_WIDTH 32

/* Currency groups and rates; group 0 is the dollar group, whose rates read as SNG_RATE_ONE */
#define SNG_FX_GROUPS            8u
#define SNG_DOLLAR_GROUP         0u
#define SNG_RATE_ONE             100000000u

/* Entry kinds of list and scrubber entries; kind 3 is refused */
#define SNG_ENTRY_NORMAL         0u
#define SNG_ENTRY_ETF            1u
#define SNG_ENTRY_FX             2u

/* Membership list entry (list_entry_t), entry 1 of a row starts at bit 48 */
#define SNG_LIST_ENTRY_WIDTH     48
#define SNG_LIST_KIND_LSB        0
#define SNG_LIST_KIND_WIDTH      2
#define SNG_LIST_CRITICAL_BIT    2
#define SNG_LIST_WEIGHT_LSB      3
#define SNG_LIST_WEIGHT_WIDTH    32
#define SNG_LIST_BASKET_LSB      35
#define SNG_LIST_BASKET_WIDTH    10
#define SNG_LIST_GROUP_LSB       45
#define SNG_LIST_GROUP_WIDTH     3

/* Basket configuration word (basket_cfg_t) */
#define SNG_BASKET_COVERAGE_LSB   0
#define SNG_BASKET_COVERAGE_WIDTH 48
#define SNG_BASKET_SELL_LSB       48
#define SNG_BASKET_BUY_LSB        112
#define SNG_BASKET_THRESHOLD_WIDTH 64
#define SNG_BASKET_ENABLE_BIT     176

/* Basket rows: write word, read views of the row and one group */
#define SNG_BASKET_ROW_ADDR(basket, view) \
  ((((unsigned)(view) & 3u) << 10) | ((unsigned)(basket) & 0x3FFu))
#define SNG_BASKET_GROUP_ADDR(basket, view, group) \
  ((((unsigned)(group) & 7u) << 12) | SNG_BASKET_ROW_ADDR(basket, view))
#define SNG_INIT_CASH_LSB          0
#define SNG_INIT_BAD_CRITICAL_LSB  64
#define SNG_INIT_REBUILDING_BIT    80
#define SNG_VIEW_GROUP_BID         0u
#define SNG_VIEW_GROUP_ASK         1u
#define SNG_VIEW_ETF_SCALED        2u
#define SNG_VIEW_ETF_RAW           3u
#define SNG_VIEW_SUM_LSB           0
#define SNG_VIEW_CARRY_LSB         80
#define SNG_VIEW_SCALED_BID_LSB    0
#define SNG_VIEW_SCALED_ASK_LSB    64
#define SNG_VIEW_COVERAGE_LSB      128
#define SNG_VIEW_BAD_CRITICAL_LSB  176
#define SNG_VIEW_RAW_BID_LSB       0
#define SNG_VIEW_RAW_ASK_LSB       32
#define SNG_VIEW_SLOT_COUNT_LSB    64
#define SNG_VIEW_SLOT_COUNT_WIDTH  6
#define SNG_VIEW_SLOT_MASK_LSB     112
#define SNG_VIEW_REBUILDING_BIT    121
#define SNG_VIEW_RATE_BID_LSB      128
#define SNG_VIEW_RATE_ASK_LSB      160

/* Scrubber tables (scrub_entry_t, scrub_basket_t) */
#define SNG_SCRUB_KIND_LSB        0
#define SNG_SCRUB_KIND_WIDTH      2
#define SNG_SCRUB_CRITICAL_BIT    2
#define SNG_SCRUB_WEIGHT_LSB      3
#define SNG_SCRUB_LEG_LSB         35
#define SNG_SCRUB_LEG_WIDTH       12
#define SNG_SCRUB_SLICE_LSB       47
#define SNG_SCRUB_GROUP_LSB       49
#define SNG_SCRUB_GROUP_WIDTH     3
#define SNG_SCRUB_BASKET_ADDR(basket, set) \
  ((((unsigned)(set) & 1u) << 10) | ((unsigned)(basket) & 0x3FFu))
#define SNG_SCRUB_COUNT_LSB       0
#define SNG_SCRUB_COUNT_WIDTH     14
#define SNG_SCRUB_FIRST_LSB       14
#define SNG_SCRUB_FIRST_WIDTH     16
#define SNG_SCRUB_CASH_LSB        30

/* Indirection and channel words */
#define SNG_INDIRECT_SLICE_MASK   0x3u
#define SNG_CHANNEL_ADDR(venue, channel) \
  ((((unsigned)(venue) & 1u) << 6) | ((unsigned)(channel) & 0x3Fu))
#define SNG_CHANNEL_NEXT_LSB      0
#define SNG_CHANNEL_SPEC_LSB      32
#define SNG_CHANNEL_EPOCH_LSB     64
#define SNG_CHANNEL_EPOCH_WIDTH   16
#define SNG_CHANNEL_SYNCED_BIT    80
#define SNG_CHANNEL_OWNED_BIT     81
#define SNG_CHANNEL_NEXT_TOP_BIT  82
#define SNG_CHANNEL_SPEC_TOP_BIT  83

/* Counters: group base, stride and event index */
#define SNG_CNT_PARSE(lane, event) (0x1000u + 0x40u * (lane) + 4u * (event))
#define SNG_CNT_TRACK(lane, event) (0x1100u + 0x20u * (lane) + 4u * (event))
#define SNG_CNT_SLICE(slice, event) (0x1200u + 0x40u * (slice) + 4u * (event))
#define SNG_CNT_OUT(event)         (0x1300u + 4u * (event))
#define SNG_CNT_SCRUB(event)       (0x1380u + 4u * (event))
#define SNG_CNT_ECC(memory, event) (0x1400u + 0x08u * (memory) + 4u * (event))

enum sng_parse_event {
  SNG_EV_PARSE_FRAME,
  SNG_EV_PARSE_RECORD,
  SNG_EV_PARSE_DROP_TYPE,
  SNG_EV_PARSE_DROP_FILTER,
  SNG_EV_PARSE_DROP_IP_HEADER,
  SNG_EV_PARSE_DROP_RUNT,
  SNG_EV_PARSE_DROP_EMPTY,
  SNG_EV_PARSE_KILL_LENGTH,
  SNG_EV_PARSE_KILL_TRUNC,
  SNG_EV_PARSE_KILL_MAXLEN,
  SNG_EV_PARSE_KILL_UDP_CSUM,
  SNG_EV_PARSE_KILL_FCS,
  SNG_EV_PARSE_KILL_TIMEOUT,
  SNG_EV_PARSE_KILL_OVERFLOW,
  SNG_EV_PARSE_COUNT
};

enum sng_track_event {
  SNG_EV_TRACK_APPLIED,
  SNG_EV_TRACK_DUPLICATE,
  SNG_EV_TRACK_KILLED,
  SNG_EV_TRACK_BAD_CHANNEL,
  SNG_EV_TRACK_BAD_TYPE,
  SNG_EV_TRACK_HEARTBEAT,
  SNG_EV_TRACK_GAP,
  SNG_EV_TRACK_COUNT
};

enum sng_slice_event {
  SNG_EV_SLICE_LOOKUP_MISS,
  SNG_EV_SLICE_INSERT_FAIL,
  SNG_EV_SLICE_CHANNEL,
  SNG_EV_SLICE_SUSPECT,
  SNG_EV_SLICE_ZERO,
  SNG_EV_SLICE_CROSSED,
  SNG_EV_SLICE_BAND,
  SNG_EV_SLICE_NO_REFERENCE,
  SNG_EV_SLICE_KILLED,
  SNG_EV_SLICE_STALE,
  SNG_EV_SLICE_UNDO,
  SNG_EV_SLICE_ECC_DROP,
  SNG_EV_SLICE_RANGE,
  SNG_EV_SLICE_COUNT
};

enum sng_out_event {
  SNG_EV_OUT_TRIGGER,
  SNG_EV_OUT_COMMIT,
  SNG_EV_OUT_KILL,
  SNG_EV_OUT_BLOCKED,
  SNG_EV_OUT_COUNT
};

enum sng_scrub_event {
  SNG_EV_SCRUB_PASS,
  SNG_EV_SCRUB_CORRECT,
  SNG_EV_SCRUB_RETRY,
  SNG_EV_SCRUB_SWAP,
  SNG_EV_SCRUB_ORDER,
  SNG_EV_SCRUB_FX_LIST,
  SNG_EV_SCRUB_COUNT
};

enum sng_ecc_event {
  SNG_EV_ECC_CORRECTED,
  SNG_EV_ECC_UNCORRECTABLE,
  SNG_EV_ECC_COUNT
};

/* Trigger stream message (trig_msg_t) */
#define SNG_TRIG_KIND_SHIFT   62
#define SNG_TRIG_TAG_SHIFT    54
#define SNG_TRIG_BASKET_SHIFT 44
#define SNG_TRIG_SIDE_SHIFT   43
#define SNG_TRIG_PRICE_SHIFT  0
#define SNG_MSG_TRIGGER       0u
#define SNG_MSG_COMMIT        1u
#define SNG_MSG_KILL          2u
#define SNG_SIDE_BUY          0u
#define SNG_SIDE_SELL         1u

/* NAV message (nav_msg_t), bit positions in the 384-bit word; Vbid and Vask are 128-bit, in 1e-12 dollar */
#define SNG_NAV_WIDTH         384
#define SNG_NAV_VALUE_WIDTH   128
#define SNG_NAV_ASK_LSB       0
#define SNG_NAV_BID_LSB       128
#define SNG_NAV_COVERAGE_LSB  304
#define SNG_NAV_FLAGS_LSB     352
#define SNG_NAV_BASKET_LSB    368
#define SNG_NAV_FLAG_CRIT_OK     (1u << 0)
#define SNG_NAV_FLAG_REBUILDING  (1u << 1)
#define SNG_NAV_FLAG_SPECULATIVE (1u << 2)

#endif
