// Leg speculation buffer

module sng_spec_buffer
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input slot_state_e [SLOTS-1:0] slot_state,

    // Record lookup at issue
    input  logic [ LEG_W-1:0] issue_leg,
    output logic              issue_hit,
    output logic              issue_open,
    output logic [SLOT_W-1:0] issue_slot,

    // Scanner lookup at issue
    input  logic [ LEG_W-1:0] scan_leg,
    output logic              scan_hit,
    output logic [SPEC_W-1:0] scan_index,

    // Host lookup: an entry counts until it leaves or its undo walk is queued
    input  logic [LEG_W-1:0] host_leg,
    output logic             host_hit,

    // Lookup in the read stage, made a cycle ahead for the leg that the stage holds next
    input  logic              stage_load,
    input  logic [ LEG_W-1:0] stage_next_leg,
    input  logic [ LEG_W-1:0] stage_leg,
    output logic              stage_hit,
    output logic              stage_pending,
    output logic [SPEC_W-1:0] stage_index,

    // Entry read in the read stage
    input  logic      [SPEC_W-1:0] read_index,
    output leg_word_t              read_word,
    output logic                   read_walked,
    input  logic      [SPEC_W-1:0] stage_entry_index,
    output logic                   stage_walked,
    output logic                   stage_went_stale,
    output logic      [SLOT_W-1:0] read_slot,
    output logic      [ TAG_W-1:0] read_tag,

    // Resolution of committed and killed entries
    output logic              resolve_valid,
    output logic [SPEC_W-1:0] resolve_index,
    output logic [ LEG_W-1:0] resolve_leg,
    output logic              resolve_kill,
    input  logic              resolve_issue,

    // Allocate or update from the write stage
    input logic                    write_valid,
    input logic                    write_alloc,
    input logic      [ SPEC_W-1:0] write_index,
    input logic      [  LEG_W-1:0] write_leg,
    input logic      [ SLOT_W-1:0] write_slot,
    input logic      [EPOCH_W-1:0] write_epoch,
    input logic      [  TAG_W-1:0] write_tag,
    input leg_word_t               write_word,
    input logic                    write_walked,
    input logic                    write_went_stale,

    // Leave, undo pending and sweep revisit
    input logic              free_valid,
    input logic [SPEC_W-1:0] free_index,
    input logic              pending_valid,
    input logic [SPEC_W-1:0] pending_index,
    input logic              release_valid,
    input logic [SPEC_W-1:0] release_index,
    input logic              revisit_valid,
    input logic [SPEC_W-1:0] revisit_index,

    output logic [SPEC_ENTRIES-1:0] valid_mask,
    output logic [  SPEC_CNT_W-1:0] count,
    output logic                    revisit_any,
    output logic [      EPOCHS-1:0] busy
);

  logic      [SPEC_ENTRIES-1:0]              valid_q;
  logic      [SPEC_ENTRIES-1:0]              resolving_q;
  logic      [SPEC_ENTRIES-1:0]              pending_q;
  logic      [SPEC_ENTRIES-1:0]              revisit_q;
  logic      [SPEC_ENTRIES-1:0]              walked_q;
  logic      [SPEC_ENTRIES-1:0]              went_stale_q;
  logic      [SPEC_ENTRIES-1:0][  LEG_W-1:0] leg_q;
  logic      [SPEC_ENTRIES-1:0][ SLOT_W-1:0] slot_q;
  logic      [SPEC_ENTRIES-1:0][EPOCH_W-1:0] epoch_q;
  logic      [SPEC_ENTRIES-1:0][  TAG_W-1:0] tag_q;
  leg_word_t                                 word_q            [SPEC_ENTRIES];
  logic      [SPEC_ENTRIES-1:0]              resolvable;
  logic      [SPEC_ENTRIES-1:0]              valid_d;
  logic      [SPEC_ENTRIES-1:0][  LEG_W-1:0] leg_d;
  logic      [SPEC_ENTRIES-1:0]              match_next;
  logic      [SPEC_ENTRIES-1:0]              match_stay;
  logic      [SPEC_ENTRIES-1:0]              stage_match;
  logic      [SPEC_ENTRIES-1:0]              stage_match_q;
  logic      [      SPEC_W-1:0]              stage_match_index;
  logic      [      SPEC_W-1:0]              stage_index_q;

  // Keep the highest entry of a match vector, as a lookup loop does
  function automatic logic [SPEC_ENTRIES-1:0] highest(input logic [SPEC_ENTRIES-1:0] match);
    logic [SPEC_ENTRIES-1:0] one;
    one = '0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (match[i]) begin
        one    = '0;
        one[i] = 1'b1;
      end
    end
    return one;
  endfunction

  function automatic logic [SPEC_W-1:0] index_of(input logic [SPEC_ENTRIES-1:0] match);
    logic [SPEC_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (match[i]) begin
        index = SPEC_W'(i);
      end
    end
    return index;
  endfunction

  assign valid_mask = valid_q;

  // Look up legs
  always_comb begin
    issue_hit  = 1'b0;
    issue_open = 1'b0;
    issue_slot = '0;
    scan_hit   = 1'b0;
    scan_index = '0;
    host_hit   = 1'b0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (valid_q[i] && leg_q[i] == issue_leg) begin
        issue_hit  = 1'b1;
        issue_open = !resolving_q[i] && !pending_q[i];
        issue_slot = slot_q[i];
      end
      if (valid_q[i] && leg_q[i] == scan_leg) begin
        scan_hit   = 1'b1;
        scan_index = SPEC_W'(i);
      end
      if (valid_q[i] && !pending_q[i] && leg_q[i] == host_leg) begin
        host_hit = 1'b1;
      end
    end
  end

  // Match the read stage's leg against the entries as they will stand after this edge. The stage takes the
  // issued leg or keeps its own, and the select comes last because the hold of the read stage is late.
  always_comb begin
    valid_d = valid_q;
    leg_d   = leg_q;
    if (free_valid) begin
      valid_d[free_index] = 1'b0;
    end
    if (release_valid) begin
      valid_d[release_index] = 1'b0;
    end
    if (write_valid && write_alloc) begin
      valid_d[write_index] = 1'b1;
      leg_d[write_index]   = write_leg;
    end
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      match_next[i] = valid_d[i] && leg_d[i] == stage_next_leg;
      match_stay[i] = valid_d[i] && leg_d[i] == stage_leg;
    end
    stage_match = stage_load ? highest(match_next) : highest(match_stay);
    stage_match_index = stage_load ? index_of(match_next) : index_of(match_stay);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_match_q <= '0;
      stage_index_q <= '0;
    end else begin
      stage_match_q <= stage_match;
      stage_index_q <= stage_match_index;
    end
  end

  assign stage_hit     = stage_match_q != '0;
  assign stage_pending = |(stage_match_q & pending_q);
  assign stage_index   = stage_index_q;

  // Read one entry
  assign read_word        = word_q[read_index];
  assign read_walked      = walked_q[read_index];
  assign stage_walked     = walked_q[stage_entry_index];
  assign stage_went_stale = went_stale_q[stage_entry_index];
  assign read_slot        = slot_q[read_index];
  assign read_tag         = tag_q[read_index];

  // Pick the lowest entry whose slot has its verdict
  always_comb begin
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      resolvable[i] = valid_q[i] && !resolving_q[i] &&
          (slot_state[slot_q[i]] == SLOT_COMMIT || slot_state[slot_q[i]] == SLOT_KILL);
    end
    resolve_valid = 1'b0;
    resolve_index = '0;
    for (int i = SPEC_ENTRIES - 1; i >= 0; i--) begin
      if (resolvable[i]) begin
        resolve_valid = 1'b1;
        resolve_index = SPEC_W'(i);
      end
    end
    resolve_leg  = leg_q[resolve_index];
    resolve_kill = slot_state[slot_q[resolve_index]] == SLOT_KILL;
  end

  // Count entries and report their epochs. An entry holds its last record's epoch busy until it leaves,
  // so its slot cannot be freed before the commit is written or the undo walk is queued.
  always_comb begin
    count       = '0;
    busy        = '0;
    revisit_any = |(revisit_q & valid_q);
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      if (valid_q[i]) begin
        count            = count + 1'b1;
        busy[epoch_q[i]] = 1'b1;
      end
    end
  end

  // Entry control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      resolving_q <= '0;
      pending_q   <= '0;
      revisit_q   <= '0;
    end else begin
      if (resolve_issue) begin
        resolving_q[resolve_index] <= 1'b1;
      end
      if (revisit_valid) begin
        revisit_q[revisit_index] <= 1'b1;
      end
      if (pending_valid) begin
        pending_q[pending_index] <= 1'b1;
        revisit_q[pending_index] <= 1'b0;
      end
      valid_q <= valid_d;
      if (free_valid) begin
        revisit_q[free_index] <= 1'b0;
      end
      if (write_valid && write_alloc) begin
        resolving_q[write_index] <= 1'b0;
        pending_q[write_index]   <= 1'b0;
        revisit_q[write_index]   <= 1'b0;
      end
    end
  end

  // Entry contents. An entry remembers that one of its records made the leg stale, until a later record
  // clears stale again, so that the commit storing it counts STALE.
  always_ff @(posedge clk) begin
    if (write_valid) begin
      word_q[write_index]  <= write_word;
      epoch_q[write_index] <= write_epoch;
      tag_q[write_index]   <= write_tag;
      if (write_alloc) begin
        leg_q[write_index]        <= write_leg;
        slot_q[write_index]       <= write_slot;
        walked_q[write_index]     <= write_walked;
        went_stale_q[write_index] <= write_went_stale;
      end else begin
        walked_q[write_index]     <= walked_q[write_index] || write_walked;
        went_stale_q[write_index] <= write_went_stale || (went_stale_q[write_index] && write_word.stale);
      end
    end
  end

endmodule
