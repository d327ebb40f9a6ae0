// Leg state proof harness

module sng_leg_state_formal
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
#(
    parameter int unsigned PROOF_LEGS  = 4,
    parameter int unsigned PROOF_SLOTS = 2
) (
    input logic clk,
    input logic rst_n,

    // Choices of the frame controller, the symbol lookup, the walk engine, the host and the scrubber
    input cfg_t                          cfg,
    input logic      [  PROOF_SLOTS-1:0] slot_go,
    input logic      [  PROOF_SLOTS-1:0] slot_kill,
    input logic      [      EPOCH_W-1:0] epoch,
    input logic                          rec_valid,
    input leg_rec_t                      rec,
    input logic                          walk_ready,
    input logic                          gap_valid,
    input gap_note_t                     gap_note,
    input logic                          host_valid,
    input host_req_t                     host_req,
    input logic                          pass_open,
    input logic      [       PASS_W-1:0] pass,
    input logic                          read_valid,
    input logic      [        LEG_W-1:0] read_leg,
    input logic                          gap_sweep,
    input logic      [SWEEP_TOKEN_W-1:0] sweep_token
);

  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(leg_rec_t)
  ) rec_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(walk_t)
  ) walk_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(gap_note_t)
  ) gap_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_host_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_leg_read_if scrub (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [EV_SLICE_COUNT-1:0] events;
  logic                      init_done;

  sng_ecc_if ecc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(ecc_gap_t)
  ) ecc_gap (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ecc_gap.ready = 1'b1;

  sng_leg_state #(
      .LEGS(PROOF_LEGS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl),
      .rec_in   (rec_in),
      .walk_out (walk_out),
      .gap_in   (gap_in),
      .host     (host),
      .scrub    (scrub),
      .drain    (drain),
      .ecc      (ecc),
      .ecc_gap  (ecc_gap),
      .events   (events),
      .init_done(init_done)
  );

  logic                          started_q = 1'b0;
  slot_state_e [      SLOTS-1:0] slot_q;
  logic                          rec_held_q;
  logic                          host_held_q;
  logic                          read_held_q;
  leg_rec_t                      rec_q;
  host_req_t                     host_req_q;
  logic        [      LEG_W-1:0] read_leg_q;
  logic        [PROOF_SLOTS-1:0] slot_rec;

  // Hold reset for the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q ? rst_n : !rst_n);
  end

  // Step the proof slots through free, speculative and resolved, and keep the others free
  for (genvar k = 0; k < PROOF_SLOTS; k++) begin : g_slot_rec
    assign slot_rec[k] = rec_valid && rec.order.spec && rec.order.slot == SLOT_W'(k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= {SLOTS{SLOT_FREE}};
    end else begin
      for (int k = 0; k < PROOF_SLOTS; k++) begin
        if (slot_go[k]) begin
          case (slot_q[k])
            SLOT_FREE: slot_q[k] <= SLOT_SPEC;
            SLOT_SPEC: slot_q[k] <= slot_kill[k] ? SLOT_KILL : SLOT_COMMIT;
            default:   slot_q[k] <= SLOT_FREE;
          endcase
        end
      end
    end
  end

  // Free a resolved slot only once the slice holds no work and no record of it waits
  always_comb begin
    for (int k = 0; k < PROOF_SLOTS; k++) begin
      if (rst_n && slot_go[k] && slot_q[k] inside {SLOT_COMMIT, SLOT_KILL}) begin
        assume (drain.busy == '0 && !slot_rec[k]);
      end
    end
  end

  assign ctl.slot_state   = slot_q;
  assign ctl.slot_release = '0;
  assign ctl.epoch        = epoch;
  assign ctl.drained      = ~drain.busy;
  assign ctl.inhibit      = 1'b0;
  assign ctl.gap_sweep    = gap_sweep;
  assign ctl.sweep_token  = sweep_token;

  // Hold a waiting record, host request and scrub read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_held_q  <= 1'b0;
      host_held_q <= 1'b0;
      read_held_q <= 1'b0;
    end else begin
      rec_held_q  <= rec_valid && !rec_in.ready;
      host_held_q <= host_valid && !host.req_ready;
      read_held_q <= read_valid && !scrub.req_ready;
    end
    rec_q      <= rec;
    host_req_q <= host_req;
    read_leg_q <= read_leg;
  end

  always_comb begin
    if (rst_n) begin
      if (rec_held_q) begin
        assume (rec_valid && rec == rec_q);
      end
      if (host_held_q) begin
        assume (host_valid && host_req == host_req_q);
      end
      if (read_held_q) begin
        assume (read_valid && read_leg == read_leg_q);
      end
    end
  end

  // Speculative records belong to a proof slot that is open when they arrive and not yet freed
  always_comb begin
    if (rst_n && rec_valid && rec.order.spec) begin
      assume (rec.order.slot < SLOT_W'(PROOF_SLOTS));
      assume (slot_q[rec.order.slot] != SLOT_FREE);
      if (!rec_held_q) begin
        assume (slot_q[rec.order.slot] == SLOT_SPEC);
      end
    end
  end

  // Read only the legs of the slice
  always_comb begin
    if (rst_n && read_valid) begin
      assume (read_leg < LEG_W'(PROOF_LEGS));
    end
  end

  assign rec_in.valid    = rec_valid;
  assign rec_in.data     = rec;
  assign walk_out.ready  = walk_ready;
  assign gap_in.valid    = gap_valid;
  assign gap_in.data     = gap_note;
  assign host.req_valid  = host_valid;
  assign host.req        = host_req;
  assign scrub.pass_open = pass_open;
  assign scrub.pass      = pass;
  assign scrub.req_valid = read_valid;
  assign scrub.req_leg   = read_leg;

  // Reach the cases that the ordering rules speak of
  always_comb begin
    if (rst_n) begin
      c_undo_pending : cover (u_dut.buf_pending_valid);
      c_walked_freed : cover (u_dut.buf_free_valid && u_dut.u_buffer.walked_q[u_dut.s2.entry]);
      c_tick_held : cover (rec_valid && !rec_in.ready && u_dut.issue_hit && !u_dut.issue_open);
      c_killed_entry : cover (slot_q[0] == SLOT_KILL && u_dut.u_buffer.valid_q != '0);
      c_corrected_hold : cover (u_dut.hold && u_dut.state_error);
      c_record_dropped : cover (u_dut.s2_valid && u_dut.s2.ecc_drop);
    end
  end

endmodule
