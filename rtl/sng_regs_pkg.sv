// Register block definitions

package sng_regs_pkg;

  import sng_pkg::*;

  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;
  localparam int unsigned COUNTER_W = 32;

  localparam logic [REG_DATA_W-1:0] BLOCK_ID = 32'h534E_4704;

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] REG_LANE_CTRL = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_FRAME = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_TIMEOUT = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_GAP_HOLD = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_LANE_FILTER = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_HASH_SEED_LO = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_HASH_SEED_HI = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] REG_TIME_PRESCALE = 16'h0038;
  localparam logic [REG_ADDR_W-1:0] REG_SCRUB_INTERVAL = 16'h003C;
  localparam logic [REG_ADDR_W-1:0] REG_PUBLISH_INTERVAL = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_SCRUB_STATUS = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0054;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_PENDING = 16'h0058;
  localparam logic [REG_ADDR_W-1:0] REG_COUNTER_CLEAR = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_CMD = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_STATUS = 16'h0084;
  localparam logic [REG_ADDR_W-1:0] REG_TBL_DATA = 16'h0090;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_STATUS = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_PATROL_INTERVAL = 16'h0104;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_INJECT = 16'h0108;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_CORR_LOG = 16'h010C;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_UNCORR_LOG = 16'h0110;

  localparam int unsigned SINGLE_REGISTERS = 20;
  localparam logic [REG_ADDR_W-1:0] SINGLE_REGISTER_OFFSETS[SINGLE_REGISTERS] = '{
      REG_ID,
      REG_BUILD,
      REG_STATUS,
      REG_CTRL,
      REG_LANE_CTRL,
      REG_MAX_FRAME,
      REG_FRAME_TIMEOUT,
      REG_GAP_HOLD,
      REG_HASH_SEED_LO,
      REG_HASH_SEED_HI,
      REG_TIME_PRESCALE,
      REG_SCRUB_INTERVAL,
      REG_PUBLISH_INTERVAL,
      REG_SCRUB_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_IRQ_PENDING,
      REG_COUNTER_CLEAR,
      REG_TBL_CMD,
      REG_TBL_STATUS
  };

  localparam int unsigned ECC_REGISTERS = 5;
  localparam logic [REG_ADDR_W-1:0] ECC_REGISTER_OFFSETS[ECC_REGISTERS] = '{
      REG_ECC_STATUS,
      REG_PATROL_INTERVAL,
      REG_ECC_INJECT,
      REG_ECC_CORR_LOG,
      REG_ECC_UNCORR_LOG
  };

  // Counter groups
  localparam logic [REG_ADDR_W-1:0] CNT_PARSE_BASE = 16'h1000;
  localparam int unsigned CNT_PARSE_STRIDE = 'h40;
  localparam logic [REG_ADDR_W-1:0] CNT_TRACK_BASE = 16'h1100;
  localparam int unsigned CNT_TRACK_STRIDE = 'h20;
  localparam logic [REG_ADDR_W-1:0] CNT_SLICE_BASE = 16'h1200;
  localparam int unsigned CNT_SLICE_STRIDE = 'h40;
  localparam logic [REG_ADDR_W-1:0] CNT_OUT_BASE = 16'h1300;
  localparam logic [REG_ADDR_W-1:0] CNT_SCRUB_BASE = 16'h1380;
  localparam int unsigned CNT_SCRUB_STRIDE = 'h20;
  localparam logic [REG_ADDR_W-1:0] CNT_ECC_BASE = 16'h1400;
  localparam int unsigned CNT_ECC_STRIDE = 'h08;

  // ECC counter events, one pair per memory code
  typedef enum int unsigned {
    EV_ECC_CORRECTED,
    EV_ECC_UNCORRECTABLE,
    EV_ECC_COUNT
  } ecc_event_e;

  // Register fields
  localparam int unsigned CTRL_TRIGGER_ENABLE = 0;
  localparam int unsigned CTRL_SCRUB_ENABLE = 1;
  localparam int unsigned CTRL_PUBLISH_ENABLE = 2;
  localparam int unsigned CTRL_SWAP_START = 8;
  localparam int unsigned LANE_CTRL_VLAN_REQUIRED = 8;
  localparam int unsigned LANE_FILTER_VLAN_ID = 16;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_SWAP_ACTIVE = 1;
  localparam int unsigned BUILD_NAV_PUB = 0;
  localparam int unsigned BUILD_SHADOW = 1;
  localparam int unsigned SCRUB_STATUS_BASKET = 0;
  localparam int unsigned SCRUB_STATUS_PASS_OPEN = 16;
  localparam int unsigned SCRUB_STATUS_SWAPPING = 17;
  localparam int unsigned ECC_STATUS_UNCORRECTABLE = 0;

  // ECC injection register
  typedef struct packed {
    logic                 armed;
    logic [6:0]           reserved_high;
    logic [3:0]           table_sel;
    logic [2:0]           reserved_low;
    logic                 two;
    logic [ECC_BIT_W-1:0] bit1;
    logic [ECC_BIT_W-1:0] bit0;
  } ecc_inject_reg_t;

  localparam logic [REG_DATA_W-1:0] ECC_INJECT_MASK = 32'h80F1_FFFF;

  // Uncorrectable errors that set ECC_STATUS.UNCORRECTABLE
  function automatic logic ecc_sets_status(input logic uncorrectable, input logic count_only, input ecc_mem_e mem);
    return uncorrectable && !count_only
        && (mem inside {ECC_MEM_LIST, ECC_MEM_LEG_STATE, ECC_MEM_LEG_CONFIG, ECC_MEM_LEG_BASIS});
  endfunction

  // ECC log registers
  typedef struct packed {
    logic                  valid;
    logic [7:0]            reserved_high;
    ecc_mem_e              mem;
    logic                  reserved_low;
    logic                  set;
    logic [SLICE_W-1:0]    slice;
    logic [ECC_ADDR_W-1:0] addr;
  } ecc_log_reg_t;

  // Reset values
  localparam logic [15:0] MAX_FRAME_RESET = 16'd1522;
  localparam logic [15:0] FRAME_TIMEOUT_RESET = 16'd1024;
  localparam logic [15:0] GAP_HOLD_RESET = 16'd64;
  localparam logic [15:0] TIME_PRESCALE_RESET = 16'd319;

  // Interrupt sources
  typedef enum int unsigned {
    IRQ_GAP,
    IRQ_SCRUB_CORRECT,
    IRQ_SWAP_DONE,
    IRQ_INSERT_FAIL,
    IRQ_FRAME_KILL,
    IRQ_TABLE_DONE,
    IRQ_ECC_CORRECTED,
    IRQ_ECC_UNCORRECTABLE,
    IRQ_COUNT
  } irq_source_e;

  // Table command register
  typedef struct packed {
    logic [5:0]             reserved_high;
    logic [SLICE_W-1:0]     slice;
    logic [1:0]             reserved_low;
    host_op_e               op;
    table_e                 table_sel;
    logic [HOST_ADDR_W-1:0] addr;
  } tbl_cmd_t;

  localparam int unsigned TBL_STATUS_BUSY = 0;
  localparam int unsigned TBL_STATUS_ERROR = 1;
  localparam int unsigned TBL_STATUS_IGNORED = 2;
  localparam int unsigned TBL_STATUS_TIMEOUT = 3;
  localparam int unsigned TBL_STATUS_ECC_ERROR = 4;

  localparam int unsigned TBL_DATA_WORDS = HOST_DATA_W / REG_DATA_W;
  localparam int unsigned TBL_TIMEOUT_CYCLES = 8192;
  localparam int unsigned TBL_TIMER_W = $clog2(TBL_TIMEOUT_CYCLES);

  // Host ports of the units, in the order of the register block's flat arrays
  localparam int unsigned HOST_PORTS = 3 * SLICES + 3;
  localparam int unsigned HOST_PORT_W = 4;
  localparam int unsigned HP_LOOKUP = 0;
  localparam int unsigned HP_LEG = SLICES;
  localparam int unsigned HP_FANOUT = 2 * SLICES;
  localparam int unsigned HP_RESOLVER = 3 * SLICES;
  localparam int unsigned HP_SCRUB = 3 * SLICES + 1;
  localparam int unsigned HP_TRACKER = 3 * SLICES + 2;

  // Table sizes, in host addresses
  localparam int unsigned SYMBOL_PLACES = 2 * CUCKOO_BUCKETS * 2;
  localparam int unsigned SYMBOL_BY_ID = 15;
  localparam int unsigned BASKET_VIEWS = 4;
  localparam int unsigned BASKET_VIEW_LSB = BASKET_W;
  localparam int unsigned BASKET_VIEW_W = 2;
  localparam int unsigned SCRUB_BASKET_ROWS = 2 * BASKETS;

  // Basket row write word
  localparam int unsigned INIT_CASH_LSB = 0;
  localparam int unsigned INIT_BAD_CRITICAL_LSB = CASH_W;
  localparam int unsigned INIT_REBUILDING = CASH_W + CRIT_W;

endpackage
