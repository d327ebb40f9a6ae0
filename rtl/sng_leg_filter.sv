// Leg sanity filter and next state

module sng_leg_filter
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input  leg_op_e                         op,
    input  logic                            killed,
    input  rec_body_t                       body,
    input  logic          [     VENUES-1:0] venue_onehot,
    input  logic          [GAP_EPOCH_W-1:0] stamp,
    input  leg_word_t                       base,
    input  leg_word_t                       prior,
    input  leg_cfg_t                        leg_cfg,
    input  logic signed   [LEG_BASIS_W-1:0] basis,
    input  logic                            rebase,
    input  logic signed   [    DELTA_W-1:0] rebase_delta,
    input  logic          [     TIME_W-1:0] now,
    input  logic          [GAP_EPOCH_W-1:0] channel_epoch,
    output filter_e                         verdict,
    output logic                            drop,
    output leg_word_t                       next,
    output fresh_change_e                   change,
    output logic signed   [    DELTA_W-1:0] bid_later,
    output logic signed   [    DELTA_W-1:0] bid_earlier,
    output logic signed   [    DELTA_W-1:0] ask_later,
    output logic signed   [    DELTA_W-1:0] ask_earlier,
    output logic                            record_walk,
    output logic                            went_stale
);

  logic                      is_quote;
  logic                      is_trade;
  logic                      is_snapshot;
  logic                      is_halt;
  logic                      is_resume;
  logic                      channel_ok;
  logic                      zero;
  logic                      crossed;
  logic                      band_bid;
  logic                      band_ask;
  logic                      range_bid;
  logic                      range_ask;
  logic                      priced;
  logic                      accept;
  logic                      stamped;
  logic        [ TIME_W-1:0] age;
  logic                      aged;
  logic                      suspect;
  leg_word_t                 word;
  logic signed [DELTA_W-1:0] quote_bid_earlier;
  logic signed [DELTA_W-1:0] quote_ask_earlier;
  logic                      quote_moved;
  logic signed [DELTA_W-1:0] other_bid_later;
  logic signed [DELTA_W-1:0] other_bid_earlier;
  logic signed [DELTA_W-1:0] other_ask_later;
  logic signed [DELTA_W-1:0] other_ask_earlier;
  logic                      unused;

  assign unused = ^{body, prior, leg_cfg};

  // True when a price is farther than the band from the reference
  function automatic logic outside_band(input logic [PRICE_W-1:0] price,
                                        input logic [PRICE_W-1:0] ref_price,
                                        input logic [PRICE_W-1:0] band);
    logic signed [PRICE_W+1:0] high;
    logic signed [PRICE_W+1:0] low;
    high = $signed({{2{price[PRICE_W-1]}}, price}) -
        $signed({{2{ref_price[PRICE_W-1]}}, ref_price}) - $signed({2'b00, band});
    low = $signed({{2{price[PRICE_W-1]}}, price}) -
        $signed({{2{ref_price[PRICE_W-1]}}, ref_price}) + $signed({2'b00, band});
    return high > 0 || low < 0;
  endfunction

  function automatic logic signed [DELTA_W-1:0] widen(input logic [PRICE_W-1:0] price);
    return $signed({price[PRICE_W-1], price});
  endfunction

  // True when a price less the basis does not fit a signed 32-bit price. That needs signs that differ,
  // and then a compare of the other bits decides, which is quicker than the subtraction.
  function automatic logic outside_range(input logic [PRICE_W-1:0] price,
                                         input logic [PRICE_W-1:0] basis_price);
    logic low_ge;
    low_ge = price[PRICE_W-2:0] >= basis_price[PRICE_W-2:0];
    return price[PRICE_W-1] != basis_price[PRICE_W-1] && low_ge != price[PRICE_W-1];
  endfunction

  // Decode the record
  assign is_quote    = op == OP_RECORD && body.rtype == REC_QUOTE;
  assign is_trade    = op == OP_RECORD && body.rtype == REC_TRADE;
  assign is_snapshot = op == OP_RECORD && body.rtype == REC_SNAPSHOT;
  assign is_halt     = op == OP_RECORD && body.rtype == REC_HALT;
  assign is_resume   = op == OP_RECORD && body.rtype == REC_RESUME;
  assign priced      = is_quote || is_snapshot;

  // Check the record against the leg
  assign channel_ok  = venue_onehot[leg_cfg.venue] && body.channel == CHANNEL_W'(leg_cfg.channel);
  assign zero        = body.px0 == '0 || (priced && body.px1 == '0);
  assign crossed     = priced && $signed(body.px0) > $signed(body.px1);
  assign band_bid    = outside_band(body.px0, base.ref_price, leg_cfg.band);
  assign band_ask    = priced && outside_band(body.px1, base.ref_price, leg_cfg.band);

  // Check the effective prices beside the band compares, so that the range check adds no level after them
  assign range_bid   = outside_range(body.px0, basis);
  assign range_ask   = outside_range(body.px1, basis);

  always_comb begin
    verdict = FILTER_ACCEPT;
    if (op != OP_RECORD) begin
      verdict = FILTER_IGNORE;
    end else if (!(is_quote || is_trade || is_snapshot || is_halt || is_resume)) begin
      verdict = FILTER_IGNORE;
    end else if (!channel_ok) begin
      verdict = FILTER_CHANNEL;
    end else if (killed) begin
      verdict = FILTER_KILLED;
    end else if ((is_quote || is_trade) && stamp != base.gap_epoch) begin
      verdict = FILTER_SUSPECT;
    end else if (is_halt || is_resume) begin
      verdict = FILTER_ACCEPT;
    end else if (!base.ref_valid) begin
      verdict = FILTER_NO_REF;
    end else if (zero) begin
      verdict = FILTER_ZERO;
    end else if (crossed) begin
      verdict = FILTER_CROSSED;
    end else if (band_bid || band_ask) begin
      verdict = FILTER_BAND;
    end else if (priced && (range_bid || range_ask)) begin
      verdict = FILTER_RANGE;
    end
  end

  // Decide a drop from the first checks alone, so that it does not wait for the band and range sums
  assign drop   = op == OP_RECORD &&
      (!(is_quote || is_trade || is_snapshot || is_halt || is_resume) || !channel_ok || killed ||
       ((is_quote || is_trade) && stamp != base.gap_epoch));
  assign accept = op == OP_RECORD && !drop && (is_halt || is_resume ||
      (base.ref_valid && !zero && !crossed && !band_bid && !band_ask && !(priced && (range_bid || range_ask))));

  // Apply the record
  always_comb begin
    word = base;
    if (op == OP_RECORD && !drop) begin
      if (!accept) begin
        word.rejected = 1'b1;
      end else if (is_halt) begin
        word.halted = 1'b1;
      end else if (is_resume) begin
        word.halted = 1'b0;
      end else if (is_trade) begin
        word.last        = body.px0;
        word.ref_price   = body.px0;
        word.update_time = now;
        word.stale       = 1'b0;
      end else begin
        word.bid         = body.px0;
        word.ask         = body.px1;
        word.has_price   = 1'b1;
        word.rejected    = 1'b0;
        word.update_time = now;
        word.stale       = 1'b0;
        if (is_snapshot) begin
          word.halted    = body.flags[REC_FLAG_HALTED];
          word.gap_epoch = stamp;
        end
      end
    end
  end

  // Age and suspect state of the result. The age is formed from the base word beside the checks, because an
  // accepted price or trade only restarts it at 0.
  assign stamped = accept && (is_trade || priced);
  assign age     = now - base.update_time;
  assign aged    = !stamped && leg_cfg.stale_limit != '0 && age > leg_cfg.stale_limit;
  assign suspect = word.gap_epoch != channel_epoch;

  always_comb begin
    next = word;
    next.stale = word.stale || aged;
    next.counted_fresh = word.has_price && word.ref_valid && !word.halted && !word.rejected &&
        !suspect && !next.stale;
  end

  assign went_stale  = next.stale && !word.stale;
  assign change      = fresh_change(prior.counted_fresh, next.counted_fresh);

  // Changes of the effective prices against the prior word, as the two operands of each subtraction. The
  // write stage subtracts them after its register, and a compare of the operands finds a change here. A
  // leg without a price counts as 0, so its first price walks as the price less the basis.
  assign quote_bid_earlier = prior.has_price ? widen(prior.bid) : widen(basis);
  assign quote_ask_earlier = prior.has_price ? widen(prior.ask) : widen(basis);
  assign quote_moved       = widen(body.px0) != quote_bid_earlier || widen(body.px1) != quote_ask_earlier;

  // Select the change of an undo or a basis write ahead of the accept, which only a record can raise. An
  // undo of a leg's first price takes it back to 0.
  always_comb begin
    other_bid_later   = '0;
    other_bid_earlier = '0;
    other_ask_later   = '0;
    other_ask_earlier = '0;
    if (rebase) begin
      other_bid_later = rebase_delta;
      other_ask_later = rebase_delta;
    end else if (base.has_price && prior.has_price) begin
      other_bid_later   = widen(base.bid);
      other_bid_earlier = widen(prior.bid);
      other_ask_later   = widen(base.ask);
      other_ask_earlier = widen(prior.ask);
    end else if (prior.has_price) begin
      other_bid_later   = widen(basis);
      other_bid_earlier = widen(prior.bid);
      other_ask_later   = widen(basis);
      other_ask_earlier = widen(prior.ask);
    end else if (base.has_price) begin
      other_bid_later   = widen(base.bid);
      other_bid_earlier = widen(basis);
      other_ask_later   = widen(base.ask);
      other_ask_earlier = widen(basis);
    end
  end

  always_comb begin
    if (accept && priced) begin
      bid_later   = widen(body.px0);
      bid_earlier = quote_bid_earlier;
      ask_later   = widen(body.px1);
      ask_earlier = quote_ask_earlier;
    end else begin
      bid_later   = other_bid_later;
      bid_earlier = other_bid_earlier;
      ask_later   = other_ask_later;
      ask_earlier = other_ask_earlier;
    end
  end

  // Report a change of either price or of the fresh state. The compares of the operands stand in for
  // the subtractions.
  assign record_walk = change != FRESH_SAME || (accept && priced ? quote_moved :
      other_bid_later != other_bid_earlier || other_ask_later != other_ask_earlier);

endmodule
