// Leg pipeline issue arbitration

module sng_leg_issue
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
#(
    parameter int unsigned LEGS = LEGS_PER_SLICE
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable,
    input slot_state_e [SLOTS-1:0] slot_state,

    // Records
    input  logic     rec_valid,
    input  leg_rec_t rec,
    output logic     rec_ready,
    output logic     rec_bad_leg,

    // Buffer state seen by a record
    input logic [    SLOT_W-1:0] issue_slot,
    input logic                  issue_hit,
    input logic                  issue_open,
    input logic [SPEC_CNT_W-1:0] entry_count,

    // Resolutions of buffered entries
    input  logic              resolve_valid,
    input  logic [SPEC_W-1:0] resolve_index,
    input  logic [ LEG_W-1:0] resolve_leg,
    input  logic              resolve_kill,
    output logic              grant_res,

    // Host commands
    input  logic      host_valid,
    input  host_req_t host_req,
    output logic      host_ready,
    output logic      cfg_write,

    // Scrub reads
    input  logic             read_valid,
    input  logic [LEG_W-1:0] read_leg,
    output logic             read_ready,

    // Scanner
    input  logic [LEG_W-1:0] scan_leg,
    input  logic             scan_hit,
    input  logic             sweep_active,
    output logic             scan_advance,
    output logic             revisit_valid,

    // Pipeline occupancy
    input logic      [WALK_CNT_W-1:0] walk_count,
    input stage_op_t                  read_op,
    input stage_op_t                  write_op,

    output logic        issue_valid,
    output read_stage_t issue
);

  localparam int unsigned SCAN_PERIOD = 16;
  localparam int unsigned SCAN_PERIOD_W = $clog2(SCAN_PERIOD);
  localparam int unsigned STARVE_W = 4;

  logic [SCAN_PERIOD_W-1:0] scan_timer_q;
  logic [              1:0] scan_tickets_q;
  logic                     scan_ticket;
  logic                     rec_killed;
  logic                     grant_rec;
  logic                     rec_conflict;
  logic                     read_blocks;
  logic                     write_blocks;
  logic                     res_conflict;
  logic                     host_conflict;
  logic                     scan_conflict;
  logic                     rec_blocked;
  logic                     rec_full;
  logic                     credit_ok;
  logic                     host_is_cfg;
  logic                     host_is_state;
  logic                     host_error;
  logic                     host_state_write;
  logic [        LEG_W-1:0] host_leg;
  logic                     host_wait_conflict;
  logic                     read_bad_leg;
  logic                     cand_rec;
  logic                     cand_res;
  logic                     cand_host;
  logic                     cand_read;
  logic                     cand_scan;
  logic                     scan_skip;
  logic                     grant_host;
  logic                     grant_read;
  logic                     grant_scan;
  logic [     STARVE_W-1:0] host_wait_q;
  logic [     STARVE_W-1:0] read_wait_q;
  logic [              1:0] spec_in_flight;

  // Hand out one scan ticket every 16 cycles, keeping at most two
  assign scan_ticket = scan_timer_q == '1 && scan_tickets_q != 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_timer_q   <= '0;
      scan_tickets_q <= '0;
    end else if (enable) begin
      scan_timer_q   <= scan_timer_q + 1'b1;
      scan_tickets_q <= scan_tickets_q + 2'(scan_ticket) - 2'(scan_advance);
    end
  end

  // Classify the record at the head of the input
  assign rec_killed  = rec.order.spec && slot_state[rec.order.slot] == SLOT_KILL;
  assign rec_bad_leg = rec.leg >= LEG_W'(LEGS);

  // Hold a record behind an older operation on its leg that it cannot follow
  function automatic logic blocks_record(input stage_op_t stage, input logic [LEG_W-1:0] rec_leg,
                                         input logic rec_spec, input logic [SLOT_W-1:0] rec_slot);
    logic follows;
    follows = stage.op == OP_RECORD &&
        (!stage.order.spec || (rec_spec && rec_slot == stage.order.slot));
    return stage.valid && stage.touch && stage.leg == rec_leg && !follows;
  endfunction

  assign res_conflict = (read_op.valid && read_op.touch && read_op.leg == resolve_leg) ||
      (write_op.valid && write_op.touch && write_op.leg == resolve_leg);
  assign host_conflict = (read_op.valid && read_op.touch && read_op.leg == host_leg) ||
      (write_op.valid && write_op.touch && write_op.leg == host_leg);
  assign scan_conflict = (read_op.valid && read_op.touch && read_op.leg == scan_leg) ||
      (write_op.valid && write_op.touch && write_op.leg == scan_leg);

  assign spec_in_flight = 2'(read_op.valid && read_op.op == OP_RECORD && read_op.order.spec) +
      2'(write_op.valid && write_op.op == OP_RECORD && write_op.order.spec);
  assign read_blocks = blocks_record(read_op, rec.leg, rec.order.spec, rec.order.slot);
  assign write_blocks = blocks_record(write_op, rec.leg, rec.order.spec, rec.order.slot);
  assign rec_conflict = read_blocks || write_blocks;
  assign rec_blocked = issue_hit && !(rec.order.spec && issue_open && issue_slot == rec.order.slot);
  assign rec_full = rec.order.spec && (32'(entry_count) + 32'(spec_in_flight) >= SPEC_ENTRIES);
  assign credit_ok = 32'(walk_count) + 32'(read_op.valid) + 32'(write_op.valid) < WALK_DEPTH;

  // Classify the host command
  assign host_leg = host_req.addr[LEG_W-1:0];
  assign host_is_cfg = host_req.table_sel == TBL_LEG_CONFIG;
  assign host_is_state = host_req.table_sel == TBL_LEG_STATE;
  assign host_error       = !(host_is_cfg || host_is_state) ||
      !(host_req.op == HOST_READ || host_req.op == HOST_WRITE) ||
      host_req.addr >= HOST_ADDR_W'(LEGS);
  assign host_state_write = !host_error && host_is_state && host_req.op == HOST_WRITE;
  assign host_wait_conflict = host_state_write && host_conflict;
  assign read_bad_leg = read_leg >= LEG_W'(LEGS);

  // Candidates for the one issue slot of this cycle. A record of a killed slot changes nothing, so it
  // skips the stall checks and only waits for a slot to count its drop. A scrub read forms no walk and
  // needs no walk queue credit.
  assign cand_rec  = enable && rec_valid && !rec_bad_leg && credit_ok &&
      (rec_killed || (!rec_conflict && !rec_blocked && !rec_full));
  assign cand_res = enable && resolve_valid && credit_ok && !res_conflict;
  assign cand_host = enable && host_valid && credit_ok && !host_wait_conflict;
  assign cand_read = enable && read_valid;
  assign scan_skip = enable && scan_tickets_q != '0 && scan_hit;
  assign cand_scan = enable && scan_tickets_q != '0 && !scan_hit && credit_ok && !scan_conflict;

  // Grant in priority order, lifting a waiting requester after 15 cycles
  always_comb begin
    grant_rec  = 1'b0;
    grant_res  = 1'b0;
    grant_host = 1'b0;
    grant_read = 1'b0;
    grant_scan = 1'b0;
    if (cand_scan && scan_tickets_q == 2'd2) begin
      grant_scan = 1'b1;
    end else if (cand_host && host_wait_q == '1) begin
      grant_host = 1'b1;
    end else if (cand_read && read_wait_q == '1) begin
      grant_read = 1'b1;
    end else if (cand_res) begin
      grant_res = 1'b1;
    end else if (cand_rec) begin
      grant_rec = 1'b1;
    end else if (cand_host) begin
      grant_host = 1'b1;
    end else if (cand_read) begin
      grant_read = 1'b1;
    end else if (cand_scan) begin
      grant_scan = 1'b1;
    end
  end

  assign issue_valid   = grant_rec || grant_res || grant_host || grant_read || grant_scan;
  assign scan_advance  = grant_scan || scan_skip;
  assign revisit_valid = scan_skip && sweep_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
      read_wait_q <= '0;
    end else begin
      if (grant_host || !host_valid) begin
        host_wait_q <= '0;
      end else if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
      if (grant_read || !read_valid) begin
        read_wait_q <= '0;
      end else if (read_wait_q != '1) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
    end
  end

  // Accept the input side
  assign rec_ready  = enable && (grant_rec || (rec_valid && rec_bad_leg));
  assign host_ready = grant_host;
  assign read_ready = grant_read;
  assign cfg_write  = grant_host && host_is_cfg && !host_error && host_req.op == HOST_WRITE;

  // Select the issued operation
  always_comb begin
    issue.op    = OP_SCAN;
    issue.leg   = scan_leg;
    issue.touch = 1'b1;
    if (grant_res) begin
      issue.op  = resolve_kill ? OP_UNDO : OP_COMMIT;
      issue.leg = resolve_leg;
    end else if (grant_rec) begin
      issue.op    = OP_RECORD;
      issue.leg   = rec.leg;
      issue.touch = !rec_killed;
    end else if (grant_host) begin
      issue.op    = OP_HOST;
      issue.leg   = host_leg;
      issue.touch = host_state_write;
    end else if (grant_read) begin
      issue.op    = OP_READ;
      issue.leg   = read_bad_leg ? '0 : read_leg;
      issue.touch = 1'b0;
    end
    issue.killed     = grant_rec && rec_killed;
    issue.body       = rec.body;
    issue.venue      = rec.venue_onehot;
    issue.stamp      = rec.gap_epoch;
    issue.order      = rec.order;
    issue.entry      = resolve_index;
    issue.host_error = host_error;
    issue.host_cfg   = host_is_cfg;
    issue.host_write = host_req.op == HOST_WRITE;
    issue.host_all   = host_req.wdata[HOST_WRITE_ALL_BIT];
    issue.host_data  = host_req.wdata[LEG_WORD_W-1:0];
    issue.read_bad   = read_bad_leg;
  end

endmodule
