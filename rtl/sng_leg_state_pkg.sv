// Leg state definitions

package sng_leg_state_pkg;

  import sng_pkg::*;

  // Committed leg word, also the host view of a TBL_LEG_STATE row
  typedef struct packed {
    logic                      counted_fresh;
    logic                      stale;
    logic                      rejected;
    logic                      halted;
    logic                      ref_valid;
    logic                      has_price;
    logic [GAP_EPOCH_W-1:0]    gap_epoch;
    logic [TIME_W-1:0]         update_time;
    logic signed [PRICE_W-1:0] ref_price;
    logic signed [PRICE_W-1:0] last;
    logic signed [PRICE_W-1:0] ask;
    logic signed [PRICE_W-1:0] bid;
  } leg_word_t;

  localparam int unsigned LEG_WORD_W = $bits(leg_word_t);
  localparam int unsigned LEG_CFG_W = $bits(leg_cfg_t);
  localparam int unsigned SPEC_W = $clog2(SPEC_ENTRIES);
  localparam int unsigned SPEC_CNT_W = $clog2(SPEC_ENTRIES + 1);

  // Leg configuration row: the configuration's code word from bit 0, the basis's above it
  localparam int unsigned LEG_ROW_W = LEG_CFG_CODE_W + LEG_BASIS_CODE_W;

  // Host view of a leg state row
  localparam int unsigned HOST_IN_BUFFER_BIT = LEG_WORD_W;
  localparam int unsigned HOST_WRITE_ALL_BIT = HOST_DATA_W - 1;

  // Walk request queue
  localparam int unsigned WALK_DEPTH = 4;
  localparam int unsigned WALK_PTR_W = $clog2(WALK_DEPTH);
  localparam int unsigned WALK_CNT_W = $clog2(WALK_DEPTH + 1);

  typedef struct packed {
    walk_t             walk;
    logic              release_entry;
    logic [SPEC_W-1:0] entry;
  } walk_slot_t;

  // Operations of the leg pipeline
  typedef enum logic [2:0] {
    OP_RECORD = 3'd0,
    OP_SCAN   = 3'd1,
    OP_COMMIT = 3'd2,
    OP_UNDO   = 3'd3,
    OP_HOST   = 3'd4,
    OP_READ   = 3'd5
  } leg_op_e;

  // Operation in a pipeline stage, as issue and drain tracking see it
  typedef struct packed {
    logic             valid;
    leg_op_e          op;
    logic [LEG_W-1:0] leg;
    logic             touch;
    order_t           order;
  } stage_op_t;

  // Issued operation, held in the read stage
  typedef struct packed {
    leg_op_e                op;
    logic [LEG_W-1:0]       leg;
    logic                   touch;
    logic                   killed;
    rec_body_t              body;
    logic [VENUES-1:0]      venue;
    logic [GAP_EPOCH_W-1:0] stamp;
    order_t                 order;
    logic [SPEC_W-1:0]      entry;
    logic                   host_error;
    logic                   host_cfg;
    logic                   host_basis;
    logic                   host_write;
    logic                   host_all;
    logic [LEG_WORD_W-1:0]  host_data;
    ecc_flip_t              host_flip;
    logic                   read_bad;
  } read_stage_t;

  // Filter verdict of one record
  typedef enum logic [3:0] {
    FILTER_ACCEPT  = 4'd0,
    FILTER_CHANNEL = 4'd1,
    FILTER_SUSPECT = 4'd2,
    FILTER_NO_REF  = 4'd3,
    FILTER_ZERO    = 4'd4,
    FILTER_CROSSED = 4'd5,
    FILTER_BAND    = 4'd6,
    FILTER_KILLED  = 4'd7,
    FILTER_IGNORE  = 4'd8,
    FILTER_ECC     = 4'd9,
    FILTER_RANGE   = 4'd10
  } filter_e;

  // Result of an operation, held in the write stage
  typedef struct packed {
    leg_op_e                   op;
    logic [LEG_W-1:0]          leg;
    logic                      touch;
    leg_word_t                 next;
    logic                      mem_write;
    logic                      entry_write;
    logic                      alloc;
    logic [SPEC_W-1:0]         entry;
    logic                      walk;
    walk_kind_e                kind;
    fresh_change_e             change;
    logic signed [DELTA_W-1:0] bid_later;
    logic signed [DELTA_W-1:0] bid_earlier;
    logic signed [DELTA_W-1:0] ask_later;
    logic signed [DELTA_W-1:0] ask_earlier;
    list_ptr_t [1:0]           list;
    order_t                    order;
    logic [SLOT_W-1:0]         entry_slot;
    logic [TAG_W-1:0]          entry_tag;
    filter_e                   verdict;
    logic                      went_stale;
    logic [HOST_DATA_W-1:0]    rdata;
    logic                      error;
    logic                      ecc_error;
    ecc_flip_t                 flip;
    logic                      read_bad;
    leg_view_t                 view;
    logic                      ecc_drop;
    ecc_gap_t                  gap;
    logic                      view_priced;
    logic signed [PRICE_W-1:0] basis;
    logic                      basis_new;
    logic                      row_write;
    logic [LEG_ROW_W-1:0]      row;
  } write_stage_t;

  function automatic fresh_change_e fresh_change(input logic was_fresh, input logic now_fresh);
    if (now_fresh && !was_fresh) begin
      return FRESH_GAIN;
    end
    if (was_fresh && !now_fresh) begin
      return FRESH_LOSS;
    end
    return FRESH_SAME;
  endfunction

endpackage
