// Scrubber private types

package sng_scrub_pkg;

  import sng_pkg::*;

  localparam int unsigned ACC_HALF_W = ACC_W / 2;

  // List memory tree and the cycles from a list request to its read word
  localparam int unsigned LIST_GROUPS = 20;
  localparam int unsigned LIST_LATENCY = 5;

  // Recomputed row of one basket
  typedef struct packed {
    fix_group_t [FX_GROUPS-1:0]       groups;
    logic [COV_W-1:0]                 coverage;
    logic signed [CRIT_W-1:0]         bad_critical;
    logic signed [SCALED_W-1:0]       etf_scaled_bid;
    logic signed [SCALED_W-1:0]       etf_scaled_ask;
    logic signed [PRICE_W-1:0]        etf_raw_bid;
    logic signed [PRICE_W-1:0]        etf_raw_ask;
    logic [SLOTS-1:0][SLOT_CNT_W-1:0] slot_count;
  } scrub_sum_t;

  // List entry waiting for its leg
  typedef struct packed {
    logic [GROUP_W-1:0]         group;
    logic signed [WEIGHT_W-1:0] weight;
    logic                       critical;
    entry_kind_e                kind;
  } scrub_term_t;

  // Scrub status shown to the register block
  typedef struct packed {
    logic [BASKET_W-1:0] basket;
    logic                pass_open;
    logic                swapping;
  } scrub_status_t;

endpackage
