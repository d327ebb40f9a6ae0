// Leg pipeline read and write stages

module sng_leg_pipe
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input slot_state_e [SLOTS-1:0] slot_state,

    // Issued operation
    input logic        issue_valid,
    input read_stage_t issue,

    // Stored state word and configuration row of the issued leg
    input logic [LEG_WORD_CODE_W-1:0] ram_code,
    input logic [      LEG_ROW_W-1:0] row_code,

    // Configuration that the read stage uses
    output leg_cfg_t leg_cfg,

    // Errors found in the read stage
    output logic dirty,
    output logic hold,
    output logic state_error,
    output logic state_bad,
    output logic cfg_error,
    output logic cfg_bad,
    output logic basis_error,
    output logic basis_bad,
    output logic basis_quiet,

    // Speculation buffer, looked up and read in the read stage
    input  logic                         stage_hit,
    input  logic                         stage_pending,
    input  logic      [      SPEC_W-1:0] stage_index,
    output logic      [      SPEC_W-1:0] read_index,
    input  leg_word_t                    entry_word,
    input  logic                         entry_walked,
    input  logic      [      SLOT_W-1:0] entry_slot,
    input  logic      [       TAG_W-1:0] entry_tag,
    input  logic      [SPEC_ENTRIES-1:0] entry_valid,

    // Time base and channel epoch of the leg
    input logic [     TIME_W-1:0] now,
    input logic [GAP_EPOCH_W-1:0] channel_epoch,

    output logic         read_valid,
    output read_stage_t  read_stage,
    output logic         write_valid,
    output write_stage_t write_stage
);

  logic                             s1_valid_q;
  read_stage_t                      s1_q;
  logic                             s2_valid_q;
  write_stage_t                     s2_q;
  logic                             forward_mem;
  logic                             forward_entry;
  logic                             last_hit;
  leg_word_t                        committed;
  leg_word_t                        host_word;
  leg_word_t                        host_given;
  leg_word_t                        base;
  leg_word_t                        prior;
  filter_e                          verdict;
  logic                             drop;
  leg_word_t                        next;
  fresh_change_e                    change;
  logic signed   [     DELTA_W-1:0] bid_later;
  logic signed   [     DELTA_W-1:0] bid_earlier;
  logic signed   [     DELTA_W-1:0] ask_later;
  logic signed   [     DELTA_W-1:0] ask_earlier;
  logic                             record_walk;
  logic                             went_stale;
  logic                             spec_effective;
  logic                             rec_hit;
  logic          [      SPEC_W-1:0] rec_index;
  logic          [SPEC_ENTRIES-1:0] taken;
  logic          [      SPEC_W-1:0] free_index;
  logic                             s1_mem_write;
  logic                             s1_entry_write;
  logic                             s1_walk;
  walk_kind_e                       s1_kind;
  logic                             view_entry;
  leg_view_t                        view;
  logic                             unused;

  // Decoded words and the held operation
  leg_word_t                        ram_word;
  leg_word_t                        ram_fixed;
  logic          [ LEG_CFG_CODE_W-1:0] cfg_code;
  logic          [LEG_BASIS_CODE_W-1:0] basis_code;
  leg_cfg_t                         cfg_raw;
  logic          [LEG_WORD_CODE_W-1:0] state_code_fixed;
  logic          [ LEG_CFG_CODE_W-1:0] cfg_code_fixed;
  logic          [LEG_BASIS_CODE_W-1:0] basis_code_fixed;
  leg_cfg_t                         cfg_fixed;
  logic signed   [    LEG_BASIS_W-1:0] basis_fixed;
  logic                             state_corrected;
  logic                             state_uncorrectable;
  logic                             cfg_corrected;
  logic                             cfg_uncorrectable;
  logic                             basis_corrected;
  logic                             basis_uncorrectable;
  logic                             state_used;
  logic                             cfg_used;
  logic                             basis_used;
  logic                             state_from_ram;
  logic                             state_dirty;
  logic                             cfg_dirty;
  logic                             basis_dirty;
  leg_word_t                        committed_fixed;
  logic                             row_clash;
  logic                             ecc_drop;
  logic                             scan_skip;
  logic                             state_fix;
  logic                             row_fix;
  logic                             host_refused;
  filter_e                          verdict_out;
  leg_word_t                        next_out;
  logic                             hold_q;
  leg_word_t                        held_word_q;
  leg_cfg_t                         held_cfg_q;
  logic signed   [    LEG_BASIS_W-1:0] held_basis_q;
  logic          [ LEG_CFG_CODE_W-1:0] held_cfg_code_q;
  logic          [LEG_BASIS_CODE_W-1:0] held_basis_code_q;
  logic                             held_state_error_q;
  logic                             held_state_bad_q;
  logic                             held_cfg_error_q;
  logic                             held_cfg_bad_q;
  logic                             held_basis_error_q;
  logic                             held_basis_bad_q;
  logic                             held_clash_q;

  // Basis of the leg, and the host commands that write the configuration row
  logic signed   [    LEG_BASIS_W-1:0] basis;
  logic                             basis_forward;
  logic signed   [    LEG_BASIS_W-1:0] basis_after;
  logic                             host_valid;
  logic                             cfg_host_write;
  logic                             state_host_write;
  logic                             full_write;
  logic                             basis_read;
  logic                             basis_write;
  logic signed   [    LEG_BASIS_W-1:0] new_basis;
  logic signed   [        DELTA_W-1:0] basis_delta;
  logic signed   [        DELTA_W-1:0] bid_after;
  logic signed   [        DELTA_W-1:0] ask_after;
  logic                             basis_range;
  logic                             basis_refused;
  logic                             basis_walk;
  logic          [     ECC_FLIP_W-1:0] host_flip_mask;
  logic          [ LEG_CFG_CODE_W-1:0] host_cfg_code;
  logic          [LEG_BASIS_CODE_W-1:0] host_basis_code;
  logic                             s1_row_write;
  logic          [      LEG_ROW_W-1:0] s1_row;
  logic                             view_priced;
  logic                             same_leg;

  assign unused      = ^{host_given, state_code_fixed, host_flip_mask};
  assign read_valid  = s1_valid_q;
  assign read_stage  = s1_q;
  assign write_valid = s2_valid_q;
  assign write_stage = s2_q;

  // Advance into the read stage unless the operation there waits for its corrected words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (!dirty) begin
      s1_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid && !dirty) begin
      s1_q <= issue;
    end
  end

  // Decode the three words beside the raw ones
  assign cfg_code   = row_code[LEG_CFG_CODE_W-1:0];
  assign basis_code = row_code[LEG_ROW_W-1:LEG_CFG_CODE_W];

  sng_secded_dec #(
      .DATA_W(LEG_STATE_DATA_W)
  ) u_state_dec (
      .code         (ram_code),
      .data         (ram_fixed),
      .code_fixed   (state_code_fixed),
      .corrected    (state_corrected),
      .uncorrectable(state_uncorrectable)
  );

  sng_secded_dec #(
      .DATA_W(LEG_CFG_DATA_W)
  ) u_cfg_dec (
      .code         (cfg_code),
      .data         (cfg_fixed),
      .code_fixed   (cfg_code_fixed),
      .corrected    (cfg_corrected),
      .uncorrectable(cfg_uncorrectable)
  );

  sng_secded_dec #(
      .DATA_W(LEG_BASIS_W)
  ) u_basis_dec (
      .code         (basis_code),
      .data         (basis_fixed),
      .code_fixed   (basis_code_fixed),
      .corrected    (basis_corrected),
      .uncorrectable(basis_uncorrectable)
  );

  assign cfg_raw  = cfg_code[LEG_CFG_DATA_W-1:0];
  assign ram_word = hold_q ? held_word_q : ram_code[LEG_STATE_DATA_W-1:0];
  assign leg_cfg  = hold_q ? held_cfg_q : cfg_raw;
  assign basis    = hold_q ? held_basis_q : basis_code[LEG_BASIS_W-1:0];

  // Classify the host command. The host fields are loaded with every operation, so each class needs the op.
  assign host_valid       = s1_q.op == OP_HOST && !s1_q.host_error;
  assign cfg_host_write   = host_valid && s1_q.host_cfg && s1_q.host_write;
  assign state_host_write = host_valid && !s1_q.host_cfg && !s1_q.host_basis && s1_q.host_write;
  assign full_write       = state_host_write && s1_q.host_all;
  assign basis_read       = host_valid && s1_q.host_basis && !s1_q.host_write;
  assign basis_write      = host_valid && s1_q.host_basis && s1_q.host_write;
  assign new_basis        = s1_q.host_data[LEG_BASIS_W-1:0];

  // Find the words that the operation needs from memory
  always_comb begin
    state_used = 1'b0;
    cfg_used   = 1'b0;
    basis_used = 1'b0;
    case (s1_q.op)
      OP_RECORD: begin
        state_used = !rec_hit;
        cfg_used   = 1'b1;
        basis_used = 1'b1;
      end
      OP_SCAN, OP_UNDO: begin
        state_used = 1'b1;
        cfg_used   = 1'b1;
        basis_used = 1'b1;
      end
      OP_COMMIT: begin
        cfg_used = 1'b1;
      end
      OP_HOST: begin
        state_used = !s1_q.host_error && !s1_q.host_cfg && !basis_read &&
            !(s1_q.host_write && s1_q.host_all);
        cfg_used   = (!s1_q.host_error && s1_q.host_cfg && !s1_q.host_write) || basis_write;
        basis_used = basis_read || basis_write;
      end
      default: begin
        state_used = !s1_q.read_bad && !forward_entry && !view_entry;
        basis_used = !s1_q.read_bad && !basis_forward;
      end
    endcase
  end

  // Hold the operation one cycle when a word it needs is not a clean code word. The raw word is used
  // meanwhile, so a clean read costs no cycle. Issue repeats the operation it sent behind this one.
  assign state_from_ram = !forward_mem && !last_hit;
  assign state_dirty    = state_used && state_from_ram && (state_corrected || state_uncorrectable);
  assign cfg_dirty      = cfg_used && (cfg_corrected || cfg_uncorrectable);
  assign basis_dirty    = basis_used && (basis_corrected || basis_uncorrectable);
  assign dirty          = s1_valid_q && !hold_q && (state_dirty || cfg_dirty || basis_dirty);
  assign hold           = hold_q;

  // The configuration row is written in the write stage, after the read of the operation behind it
  assign row_clash = s2_valid_q && s2_q.row_write && same_leg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= dirty;
    end
  end

  always_ff @(posedge clk) begin
    if (dirty) begin
      held_word_q        <= committed_fixed;
      held_cfg_q         <= cfg_fixed;
      held_state_error_q <= state_used && state_from_ram && state_corrected;
      held_state_bad_q   <= state_used && state_from_ram && state_uncorrectable;
      held_cfg_error_q   <= cfg_used && cfg_corrected;
      held_cfg_bad_q     <= cfg_used && cfg_uncorrectable;
      held_basis_q       <= basis_fixed;
      held_basis_error_q <= basis_used && basis_corrected;
      held_basis_bad_q   <= basis_used && basis_uncorrectable;
      held_cfg_code_q    <= (s1_q.op == OP_SCAN) ? cfg_code_fixed : cfg_code;
      held_basis_code_q  <= basis_code_fixed;
      held_clash_q       <= row_clash;
    end
  end

  // Report what the held operation found
  assign state_error = hold_q && held_state_error_q;
  assign state_bad   = hold_q && held_state_bad_q;
  assign cfg_error   = hold_q && held_cfg_error_q;
  assign cfg_bad     = hold_q && held_cfg_bad_q;
  assign basis_error = hold_q && held_basis_error_q;
  assign basis_bad   = hold_q && held_basis_bad_q;

  // Pick the newest copy of the leg
  sng_leg_forward u_forward (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_load     (issue_valid && !dirty),
      .issue_leg      (issue.leg),
      .read_valid     (s1_valid_q),
      .read_stage     (s1_q),
      .write_valid    (s2_valid_q),
      .write_stage    (s2_q),
      .stage_hit      (stage_hit),
      .stage_index    (stage_index),
      .entry_word     (entry_word),
      .ram_word       (ram_word),
      .ram_fixed      (ram_fixed),
      .same_leg       (same_leg),
      .forward_mem    (forward_mem),
      .forward_entry  (forward_entry),
      .last_hit       (last_hit),
      .committed      (committed),
      .committed_fixed(committed_fixed),
      .rec_hit        (rec_hit),
      .rec_index      (rec_index),
      .base           (base),
      .prior          (prior)
  );

  assign read_index    = (s1_q.op == OP_COMMIT || s1_q.op == OP_UNDO) ? s1_q.entry : stage_index;

  assign host_given    = s1_q.host_data;

  always_comb begin
    host_word = committed;
    if (full_write) begin
      host_word = s1_q.host_data;
    end else if (state_host_write) begin
      host_word.ref_price = host_given.ref_price;
      host_word.ref_valid = host_given.ref_valid;
    end
  end

  // Check a basis write against the committed prices. Its walk moves both sides by the old basis less
  // the new one, and a bad old basis leaves that change unknown, so the write then walks nothing.
  assign bid_after     = $signed({committed.bid[PRICE_W-1], committed.bid}) -
      $signed({new_basis[LEG_BASIS_W-1], new_basis});
  assign ask_after     = $signed({committed.ask[PRICE_W-1], committed.ask}) -
      $signed({new_basis[LEG_BASIS_W-1], new_basis});
  assign basis_range   = committed.has_price &&
      (bid_after[DELTA_W-1] != bid_after[DELTA_W-2] || ask_after[DELTA_W-1] != ask_after[DELTA_W-2]);
  assign basis_refused = basis_write && (state_bad || cfg_bad || basis_range);
  assign basis_walk    = basis_write && !basis_refused && !basis_bad && committed.has_price;
  assign basis_quiet   = basis_write && !state_bad && !committed.has_price;
  assign basis_delta   = $signed({basis[LEG_BASIS_W-1], basis}) -
      $signed({new_basis[LEG_BASIS_W-1], new_basis});

  // Take the basis that a write ahead has just stored, for a scrub read that read the row before it
  assign basis_forward = s2_valid_q && s2_q.row_write && s2_q.basis_new && same_leg;

  always_comb begin
    basis_after = basis;
    if (basis_forward) begin
      basis_after = s2_q.basis;
    end else if (basis_write) begin
      basis_after = new_basis;
    end else if (full_write) begin
      basis_after = '0;
    end
  end

  sng_leg_filter u_filter (
      .op           (s1_q.op),
      .killed       (s1_q.killed),
      .body         (s1_q.body),
      .venue_onehot (s1_q.venue),
      .stamp        (s1_q.stamp),
      .base         (base),
      .prior        (prior),
      .leg_cfg      (leg_cfg),
      .basis        (basis),
      .rebase       (basis_write),
      .rebase_delta (basis_delta),
      .now          (now),
      .channel_epoch(channel_epoch),
      .verdict      (verdict),
      .drop         (drop),
      .next         (next),
      .change       (change),
      .bid_later    (bid_later),
      .bid_earlier  (bid_earlier),
      .ask_later    (ask_later),
      .ask_earlier  (ask_earlier),
      .record_walk  (record_walk),
      .went_stale   (went_stale)
  );

  // Find a free entry, leaving out one the write stage is taking
  always_comb begin
    taken = entry_valid;
    if (s2_valid_q && s2_q.alloc) begin
      taken[s2_q.entry] = 1'b1;
    end
    free_index = '0;
    for (int i = SPEC_ENTRIES - 1; i >= 0; i--) begin
      if (!taken[i]) begin
        free_index = SPEC_W'(i);
      end
    end
  end

  // Decide what the operation writes and walks. An operation never uses an uncorrectable word: a
  // record is dropped, the scanner skips the leg, a commit writes its entry as buffered and an undo
  // leaves memory as it is. A scan writes a corrected word back.
  assign spec_effective = s1_q.order.spec && slot_state[s1_q.order.slot] != SLOT_COMMIT;
  assign ecc_drop       = s1_q.op == OP_RECORD && (state_bad || cfg_bad || basis_bad);
  assign scan_skip      = s1_q.op == OP_SCAN && (state_bad || cfg_bad || basis_bad);
  assign state_fix      = s1_q.op == OP_SCAN && !scan_skip && state_error;
  assign row_fix        = s1_q.op == OP_SCAN && !scan_skip && (cfg_error || basis_error) && !held_clash_q;
  assign host_refused   = state_host_write && (stage_hit || state_bad);
  assign verdict_out    = ecc_drop ? FILTER_ECC : verdict;
  assign next_out       = (s1_q.op == OP_COMMIT && cfg_bad) ? base : next;

  always_comb begin
    s1_mem_write   = 1'b0;
    s1_entry_write = 1'b0;
    s1_walk        = change != FRESH_SAME && !cfg_bad;
    s1_kind        = WALK_STATUS;
    case (s1_q.op)
      OP_RECORD: begin
        s1_entry_write = !drop && !ecc_drop && (rec_hit || spec_effective);
        s1_mem_write   = !drop && !ecc_drop && !s1_entry_write;
        s1_walk        = !drop && !ecc_drop && record_walk;
        s1_kind        = WALK_TICK;
      end
      OP_SCAN: begin
        s1_mem_write = !scan_skip && (state_fix || next.stale != committed.stale ||
            next.counted_fresh != committed.counted_fresh);
        s1_walk      = !scan_skip && change != FRESH_SAME;
      end
      OP_COMMIT: begin
        s1_mem_write = 1'b1;
      end
      OP_UNDO: begin
        s1_mem_write = !state_bad && !cfg_bad && !basis_bad;
        s1_walk      = !state_bad && !cfg_bad && !basis_bad && (entry_walked || change != FRESH_SAME);
        s1_kind      = entry_walked ? WALK_UNDO : WALK_STATUS;
      end
      OP_HOST: begin
        s1_mem_write = state_host_write && !host_refused;
        s1_walk      = basis_walk;
        s1_kind      = basis_write ? WALK_BASIS : WALK_STATUS;
      end
      default: begin
        s1_walk = 1'b0;
      end
    endcase
  end

  // Write the configuration row. The RAM has no write mask, so the word that a command does not write is
  // stored as this operation read it, and a scanner write-back stores both words corrected.
  assign host_flip_mask = ecc_flip_mask(s1_q.host_flip);

  sng_secded_enc #(
      .DATA_W(LEG_CFG_DATA_W)
  ) u_cfg_enc (
      .data(s1_q.host_data[LEG_CFG_W-1:0]),
      .code(host_cfg_code)
  );

  sng_secded_enc #(
      .DATA_W(LEG_BASIS_W)
  ) u_basis_enc (
      .data(new_basis),
      .code(host_basis_code)
  );

  always_comb begin
    s1_row_write = 1'b0;
    s1_row       = {basis_code, cfg_code};
    if (hold_q) begin
      s1_row = {held_basis_code_q, held_cfg_code_q};
    end
    if (row_fix) begin
      s1_row_write = 1'b1;
    end else if (cfg_host_write) begin
      s1_row_write                    = 1'b1;
      s1_row[LEG_CFG_CODE_W-1:0]      = host_cfg_code ^ host_flip_mask[LEG_CFG_CODE_W-1:0];
    end else if (basis_write) begin
      s1_row_write                    = !basis_refused;
      s1_row[LEG_ROW_W-1:LEG_CFG_CODE_W] = host_basis_code ^ host_flip_mask[LEG_BASIS_CODE_W-1:0];
    end else if (full_write) begin
      s1_row_write                    = !host_refused;
      s1_row[LEG_ROW_W-1:LEG_CFG_CODE_W] = '0;
    end
  end

  // Read the newest values of the leg. A record ahead in the write stage wins, then a buffered entry
  // that no commit ahead has just written back and whose undo is not queued, then the committed word.
  assign view_entry = stage_hit && !stage_pending && !forward_mem;

  always_comb begin
    view = '0;
    if (state_bad || basis_bad) begin
      view.ecc_bad = 1'b1;
    end else if (!s1_q.read_bad) begin
      if (forward_entry) begin
        view.bid           = s2_q.next.bid;
        view.ask           = s2_q.next.ask;
        view.counted_fresh = s2_q.next.counted_fresh;
        view.speculative   = 1'b1;
        view.slot          = s2_q.alloc ? s2_q.order.slot : entry_slot;
      end else if (view_entry) begin
        view.bid           = entry_word.bid;
        view.ask           = entry_word.ask;
        view.counted_fresh = entry_word.counted_fresh;
        view.speculative   = 1'b1;
        view.slot          = entry_slot;
      end else begin
        view.bid           = committed.bid;
        view.ask           = committed.ask;
        view.counted_fresh = committed.counted_fresh;
      end
    end
  end

  always_comb begin
    if (forward_entry) begin
      view_priced = s2_q.next.has_price;
    end else if (view_entry) begin
      view_priced = entry_word.has_price;
    end else begin
      view_priced = committed.has_price;
    end
  end

  // Advance into the write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !dirty;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_q.op          <= s1_q.op;
      s2_q.leg         <= s1_q.leg;
      s2_q.touch       <= s1_q.touch;
      s2_q.next        <= (s1_q.op == OP_HOST) ? host_word : next_out;
      s2_q.mem_write   <= s1_mem_write;
      s2_q.entry_write <= s1_entry_write;
      s2_q.alloc       <= s1_entry_write && !rec_hit;
      s2_q.entry       <= (s1_q.op == OP_RECORD) ? (rec_hit ? rec_index : free_index) : s1_q.entry;
      s2_q.walk        <= s1_walk;
      s2_q.kind        <= s1_kind;
      s2_q.change      <= (s1_q.op == OP_HOST) ? FRESH_SAME : change;
      s2_q.bid_later   <= bid_later;
      s2_q.bid_earlier <= bid_earlier;
      s2_q.ask_later   <= ask_later;
      s2_q.ask_earlier <= ask_earlier;
      s2_q.list        <= leg_cfg.list;
      s2_q.order       <= s1_q.order;
      s2_q.entry_slot  <= entry_slot;
      s2_q.entry_tag   <= entry_tag;
      s2_q.verdict     <= verdict_out;
      s2_q.went_stale  <= went_stale;
      s2_q.error       <= s1_q.host_error || host_refused || basis_refused;
      s2_q.ecc_error   <= state_bad || cfg_bad || basis_bad;
      s2_q.flip        <= (s1_q.op == OP_HOST) ? s1_q.host_flip : '0;
      s2_q.rdata       <= '0;
      if (s1_q.host_write || s1_q.host_error) begin
        s2_q.rdata <= '0;
      end else if (s1_q.host_cfg) begin
        s2_q.rdata[LEG_CFG_W-1:0] <= leg_cfg;
      end else if (s1_q.host_basis) begin
        s2_q.rdata[LEG_BASIS_W-1:0] <= basis;
      end else begin
        s2_q.rdata[LEG_WORD_W-1:0]     <= committed;
        s2_q.rdata[HOST_IN_BUFFER_BIT] <= stage_hit;
      end
      s2_q.read_bad    <= s1_q.read_bad;
      s2_q.view        <= view;
      s2_q.ecc_drop    <= ecc_drop;
      s2_q.gap.venue   <= s1_q.venue[1];
      s2_q.gap.channel <= s1_q.body.channel[CHAN_W-1:0];
      s2_q.gap.lane    <= s1_q.order.tag[TAG_W-1-:LANE_W];
      s2_q.view_priced <= view_priced;
      s2_q.basis       <= basis_after;
      s2_q.basis_new   <= basis_write || full_write;
      s2_q.row_write   <= s1_row_write;
      s2_q.row         <= s1_row;
    end
  end

endmodule
