// Leg state cover points

module sng_leg_state_cov
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      scan_skip,
    input logic [        SPEC_W-1:0] scan_index,
    input logic                      resolve_issue,
    input logic [        SPEC_W-1:0] resolve_index,
    input logic                      resolve_kill,
    input logic [EV_SLICE_COUNT-1:0] events,
    input logic                      held,
    input leg_op_e                   held_op,
    input logic                      state_error,
    input logic                      state_bad,
    input logic                      cfg_error,
    input logic                      cfg_bad,
    input logic                      lost_taken,
    input logic                      gap_waiting,
    input logic                      fix_dropped,
    input logic                      held_write,
    input logic                      basis_error,
    input logic                      basis_bad,
    input logic                      basis_wait,
    input logic                      basis_walk,
    input logic                      record_behind_basis,
    input logic                      entry_stale_stored
);

  // Leg state drops and undo walks
  covergroup cg_leg_event with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins channel = {EV_SLICE_CHANNEL};
      bins suspect = {EV_SLICE_SUSPECT};
      bins zero = {EV_SLICE_ZERO};
      bins crossed = {EV_SLICE_CROSSED};
      bins band = {EV_SLICE_BAND};
      bins no_reference = {EV_SLICE_NO_REFERENCE};
      bins killed = {EV_SLICE_KILLED};
      bins stale = {EV_SLICE_STALE};
      bins undo = {EV_SLICE_UNDO};
      bins ecc_drop = {EV_SLICE_ECC_DROP};
      bins range = {EV_SLICE_RANGE};
    }
  endgroup

  cg_leg_event u_event = new();

  // Sample every raised event
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned reason = 0; reason < EV_SLICE_COUNT; reason++) begin
        if (events[reason]) begin
          u_event.sample(reason);
        end
      end
    end
  end

  logic [SPEC_ENTRIES-1:0] skipped_q;

  // Remember buffered entries that the scanner stepped over until they resolve
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped_q <= '0;
    end else begin
      if (resolve_issue) begin
        skipped_q[resolve_index] <= 1'b0;
      end
      if (scan_skip) begin
        skipped_q[scan_index] <= 1'b1;
      end
    end
  end

  // Kill of an entry whose leg the scanner skipped
  c_kill_scan_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
    resolve_issue && resolve_kill && skipped_q[resolve_index]);

  // Errors found by each reader, numbered reader * 4 + word * 2 + uncorrectable
  localparam int unsigned READER_RECORD = 0;
  localparam int unsigned READER_SCAN = 4;
  localparam int unsigned READER_READ = 8;
  localparam int unsigned READER_HOST = 12;

  covergroup cg_leg_ecc with function sample (int unsigned found);
    cp_found: coverpoint found {
      bins record_state_corrected = {READER_RECORD};
      bins record_state_uncorrectable = {READER_RECORD + 1};
      bins record_config_corrected = {READER_RECORD + 2};
      bins record_config_uncorrectable = {READER_RECORD + 3};
      bins scan_state_corrected = {READER_SCAN};
      bins scan_state_uncorrectable = {READER_SCAN + 1};
      bins scan_config_corrected = {READER_SCAN + 2};
      bins scan_config_uncorrectable = {READER_SCAN + 3};
      bins read_state_corrected = {READER_READ};
      bins read_state_uncorrectable = {READER_READ + 1};
      bins host_state_corrected = {READER_HOST};
      bins host_state_uncorrectable = {READER_HOST + 1};
      bins host_config_corrected = {READER_HOST + 2};
      bins host_config_uncorrectable = {READER_HOST + 3};
    }
  endgroup

  cg_leg_ecc u_ecc = new();

  int unsigned reader;

  always_comb begin
    case (held_op)
      OP_RECORD: reader = READER_RECORD;
      OP_SCAN:   reader = READER_SCAN;
      OP_READ:   reader = READER_READ;
      OP_HOST:   reader = READER_HOST;
      default:   reader = 16;
    endcase
  end

  // Sample each error of the held operation
  always @(posedge clk) begin
    if (rst_n && held) begin
      if (state_error) begin
        u_ecc.sample(reader);
      end
      if (state_bad) begin
        u_ecc.sample(reader + 1);
      end
      if (cfg_error) begin
        u_ecc.sample(reader + 2);
      end
      if (cfg_bad) begin
        u_ecc.sample(reader + 3);
      end
    end
  end

  // Basis errors found by each reader, numbered reader * 2 + uncorrectable
  localparam int unsigned BASIS_RECORD = 0;
  localparam int unsigned BASIS_SCAN = 2;
  localparam int unsigned BASIS_READ = 4;
  localparam int unsigned BASIS_HOST = 6;
  localparam int unsigned BASIS_WRITE = 8;

  covergroup cg_leg_basis_ecc with function sample (int unsigned found);
    cp_found: coverpoint found {
      bins record_corrected = {BASIS_RECORD};
      bins record_uncorrectable = {BASIS_RECORD + 1};
      bins scan_corrected = {BASIS_SCAN};
      bins scan_uncorrectable = {BASIS_SCAN + 1};
      bins read_corrected = {BASIS_READ};
      bins read_uncorrectable = {BASIS_READ + 1};
      bins host_corrected = {BASIS_HOST};
      bins host_uncorrectable = {BASIS_HOST + 1};
      bins write_corrected = {BASIS_WRITE};
      bins write_uncorrectable = {BASIS_WRITE + 1};
    }
  endgroup

  cg_leg_basis_ecc u_basis_ecc = new();

  int unsigned basis_reader;

  always_comb begin
    case (held_op)
      OP_RECORD: basis_reader = BASIS_RECORD;
      OP_SCAN:   basis_reader = BASIS_SCAN;
      OP_READ:   basis_reader = BASIS_READ;
      OP_HOST:   basis_reader = held_write ? BASIS_WRITE : BASIS_HOST;
      default:   basis_reader = 16;
    endcase
  end

  // Sample each basis error of the held operation
  always @(posedge clk) begin
    if (rst_n && held) begin
      if (basis_error) begin
        u_basis_ecc.sample(basis_reader);
      end
      if (basis_bad) begin
        u_basis_ecc.sample(basis_reader + 1);
      end
    end
  end

  // Basis write taken from the port to wait for its buffered leg
  c_basis_wait :
  cover property (@(posedge clk) disable iff (!rst_n) basis_wait);

  // Basis walk queued
  c_basis_walk :
  cover property (@(posedge clk) disable iff (!rst_n) basis_walk);

  // Record of a leg waiting right behind a basis write of that leg
  c_record_behind_basis :
  cover property (@(posedge clk) disable iff (!rst_n) record_behind_basis);

  // Record lost by the lookup
  c_lost_record :
  cover property (@(posedge clk) disable iff (!rst_n) lost_taken);

  // Gap request waiting for the tracker
  c_gap_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) gap_waiting);

  // Scanner write-back dropped for a newer configuration write
  c_fix_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) fix_dropped);

  // Commit counting STALE for a leg that its records made stale in the buffer
  c_entry_stale_stored :
  cover property (@(posedge clk) disable iff (!rst_n) entry_stale_stored);

endmodule

bind sng_leg_state sng_leg_state_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .scan_skip    (scan_advance && scan_hit),
    .scan_index   (scan_index),
    .resolve_issue(grant_res),
    .resolve_index(resolve_index),
    .resolve_kill (resolve_kill),
    .events       (events),
    .held         (hold),
    .held_op      (s1.op),
    .state_error  (state_error),
    .state_bad    (state_bad),
    .cfg_error    (cfg_error),
    .cfg_bad      (cfg_bad),
    .lost_taken   (lost_taken),
    .gap_waiting  (ecc_gap.valid && !ecc_gap.ready),
    .fix_dropped  (hold && s1.op == OP_SCAN && cfg_error && !state_bad && u_pipe.held_clash_q),
    .held_write   (s1.host_write),
    .basis_error  (basis_error),
    .basis_bad    (basis_bad),
    .basis_wait   (u_issue.basis_latch && host_hit),
    .basis_walk   (push && push_slot.walk.kind == sng_pkg::WALK_BASIS),
    .record_behind_basis(rec_in.valid && !u_issue.rec_killed && s2_valid && s2.op == OP_HOST &&
                         s2.kind == sng_pkg::WALK_BASIS && s2.row_write && rec.leg == s2.leg),
    .entry_stale_stored(stale_store && s2.op == OP_COMMIT && !s2.went_stale)
);
