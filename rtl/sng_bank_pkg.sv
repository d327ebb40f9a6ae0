// Accumulator bank private types

package sng_bank_pkg;

  import sng_pkg::*;

  typedef enum logic [2:0] {
    OP_UPDATE = 3'd0,
    OP_READ   = 3'd1,
    OP_INIT   = 3'd2,
    OP_OPEN   = 3'd3,
    OP_CHECK  = 3'd4,
    OP_ABORT  = 3'd5
  } bank_op_e;

  localparam int unsigned GROUP_ADDR_W = ROW_W + GROUP_W;
  localparam int unsigned GROUP_WORDS = BANK_ROWS * FX_GROUPS;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(FX_GROUPS - 1);

  // One access of the read-modify-write pipeline, in a form common to updates, pass commands and background
  // requests. A check or a row write runs as one access per group, and only its first access touches the row
  // fields. A check carries the recomputed row and group in the delta and rate fields.
  typedef struct packed {
    bank_op_e                         op;
    upd_kind_e                        kind;
    // Kind decoded where the update enters, for the row update a stage later
    logic                             tick;
    logic                             undo;
    logic [BASKET_W-1:0]              basket;
    logic [GROUP_W-1:0]               group;
    logic                             first;
    logic                             last;
    logic                             evaluate;
    logic                             refresh_only;
    logic                             clear_groups;
    logic                             respond;
    logic [ACC_W-1:0]                 d_nav_bid;
    logic [ACC_W-1:0]                 d_nav_ask;
    logic                             rate_write;
    logic signed [PRICE_W-1:0]        rate_bid;
    logic signed [PRICE_W-1:0]        rate_ask;
    logic [COV_W-1:0]                 d_coverage;
    logic [CRIT_W-1:0]                d_bad_critical;
    logic                             etf_write;
    logic signed [SCALED_W-1:0]       etf_scaled_bid;
    logic signed [SCALED_W-1:0]       etf_scaled_ask;
    logic signed [PRICE_W-1:0]        etf_raw_bid;
    logic signed [PRICE_W-1:0]        etf_raw_ask;
    logic                             rebuilding;
    order_t                           order;
    logic                             slot_first;
    mark_t                            mark;
    logic [PASS_W-1:0]                pass;
    logic                             swap;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] slot_count;
  } bank_op_t;

  // Marked changes of one group since the open
  typedef struct packed {
    logic [ACC_W-1:0]          bid_sum;
    logic [ACC_W-1:0]          bid_carry;
    logic [ACC_W-1:0]          ask_sum;
    logic [ACC_W-1:0]          ask_carry;
    logic                      rates_written;
    logic signed [PRICE_W-1:0] rate_bid;
    logic signed [PRICE_W-1:0] rate_ask;
  } capture_group_t;

  // Capture row of the open pass: the marked changes since the open
  typedef struct packed {
    capture_group_t [FX_GROUPS-1:0]   groups;
    logic [COV_W-1:0]                 coverage;
    logic [CRIT_W-1:0]                bad_critical;
    logic                             etf_written;
    logic signed [SCALED_W-1:0]       etf_scaled_bid;
    logic signed [SCALED_W-1:0]       etf_scaled_ask;
    logic signed [PRICE_W-1:0]        etf_raw_bid;
    logic signed [PRICE_W-1:0]        etf_raw_ask;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] slot_change;
  } capture_t;

  // Result of one access, written back and sent on
  typedef struct packed {
    logic                evaluate;
    logic                background;
    logic                write;
    logic                fix;
    fix_op_e             fix_op;
    logic                mismatch;
    logic                rebuild;
    upd_kind_e           kind;
    logic [BASKET_W-1:0] basket;
    logic [GROUP_W-1:0]  group;
    logic                refresh_only;
    logic                clear_groups;
    order_t              order;
    acc_row_t            row;
    group_row_t          values;
    logic [SLOTS-1:0]    slot_mask;
    logic [SLOTS-1:0]    slot_pending;
    logic                rebuilding;
  } bank_result_t;

  function automatic logic [GROUP_ADDR_W-1:0] group_addr(input logic [BASKET_W-1:0] basket,
                                                         input logic [GROUP_W-1:0] group);
    return {basket_row(basket), group};
  endfunction

endpackage
