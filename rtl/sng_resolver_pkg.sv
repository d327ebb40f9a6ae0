// Resolver private types

package sng_resolver_pkg;

  import sng_pkg::*;

  // One evaluation's triggers, queued per lane
  typedef struct packed {
    logic [EPOCH_W-1:0]        epoch;
    logic [TAG_W-1:0]          tag;
    logic [BASKET_W-1:0]       basket;
    logic                      buy;
    logic                      sell;
    logic signed [PRICE_W-1:0] buy_price;
    logic signed [PRICE_W-1:0] sell_price;
  } trig_entry_t;

  localparam int unsigned TRIG_ENTRY_W = $bits(trig_entry_t);

  // Margins are summed modulo 2^MARGIN_W, wide enough for eight converted groups and the scaled limit. A new
  // product reaches the margin as three rows that add up to it modulo 2^MARGIN_W.
  localparam int unsigned MARGIN_W = CONV_W + 4;
  localparam int unsigned PRODUCT_ROWS = 3;
  localparam int unsigned PRODUCT_LOW_W = CONV_W / 2;
  localparam int unsigned BASKET_CFG_W = $bits(basket_cfg_t);

  // Arm state of one basket side, provisional while any slot is set
  typedef struct packed {
    logic             armed;
    logic             base;
    logic [SLOTS-1:0] slots;
  } arm_t;

endpackage
