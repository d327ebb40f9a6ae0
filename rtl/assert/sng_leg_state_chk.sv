// Leg state checks

module sng_leg_state_chk
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init_done,
    input logic                                       rec_valid,
    input logic                                       rec_ready,
    input logic                                       walk_valid,
    input logic                                       walk_ready,
    input walk_t                                      walk,
    input logic                                       host_req_valid,
    input logic                                       host_req_ready,
    input logic                                       host_rsp_valid,
    input logic                                       scrub_req_valid,
    input logic                                       scrub_req_ready,
    input logic                                       scrub_rsp_valid,
    input slot_state_e [       SLOTS-1:0]             slot_state,
    input logic        [SPEC_ENTRIES-1:0]             entry_valid,
    input logic        [SPEC_ENTRIES-1:0]             entry_pending,
    input logic        [SPEC_ENTRIES-1:0]             entry_walked,
    input logic        [SPEC_ENTRIES-1:0][ LEG_W-1:0] entry_leg,
    input logic        [SPEC_ENTRIES-1:0][SLOT_W-1:0] entry_slot,
    input logic                                       alloc_valid,
    input logic        [      SPEC_W-1:0]             alloc_index,
    input logic                                       release_valid,
    input logic        [      SPEC_W-1:0]             release_index,
    input logic                                       push,
    input walk_kind_e                                 push_kind,
    input logic        [       LEG_W-1:0]             push_leg,
    input logic                                       grant_rec,
    input logic                                       rec_killed,
    input logic                                       issue_hit,
    input logic                                       issue_open
);

  logic duplicate_leg;
  logic pending_tick;

  // Find two entries of one leg, or a tick pushed while its leg waits for its undo to be taken
  always_comb begin
    duplicate_leg = 1'b0;
    pending_tick  = 1'b0;
    for (int unsigned i = 0; i < SPEC_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < SPEC_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_leg[i] == entry_leg[j]) begin
          duplicate_leg = 1'b1;
        end
      end
      if (push && push_kind == WALK_TICK && entry_valid[i] && entry_pending[i] &&
          entry_leg[i] == push_leg) begin
        pending_tick = 1'b1;
      end
    end
  end

  // Handshakes
  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_ready |=> walk_valid && $stable(
      walk
  ));

  a_no_record_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |-> init_done);

  a_no_host_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_ready |-> init_done && host_req_valid);

  a_host_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_req_valid && host_req_ready |-> ##3 host_rsp_valid);

  a_scrub_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_req_valid && scrub_req_ready |-> ##3 scrub_rsp_valid);

  // Speculation buffer
  a_one_entry_per_leg :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_leg);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !entry_valid[alloc_index]);

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> entry_valid[release_index] && entry_pending[release_index]);

  for (genvar i = 0; i < SPEC_ENTRIES; i++) begin : g_entry
    a_leave_after_undo :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[i] && entry_walked[i] && slot_state[entry_slot[i]] == SLOT_KILL ##1 !entry_valid[i]
        |-> $past(
        release_valid && release_index == SPEC_W'(i)
    ));
  end

  // Walk order of one leg
  a_no_tick_before_undo :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_tick);

  a_record_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_rec && !rec_killed |-> !(issue_hit && !issue_open));

  c_undo_taken :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid);

  c_chain :
  cover property (@(posedge clk) disable iff (!rst_n) grant_rec && issue_hit && issue_open);

endmodule

bind sng_leg_state sng_leg_state_chk u_sng_leg_state_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .rec_valid      (rec_in.valid),
    .rec_ready      (rec_in.ready),
    .walk_valid     (walk_out.valid),
    .walk_ready     (walk_out.ready),
    .walk           (walk_out.data),
    .host_req_valid (host.req_valid),
    .host_req_ready (host.req_ready),
    .host_rsp_valid (host.rsp_valid),
    .scrub_req_valid(scrub.req_valid),
    .scrub_req_ready(scrub.req_ready),
    .scrub_rsp_valid(scrub.rsp_valid),
    .slot_state     (ctl.slot_state),
    .entry_valid    (u_buffer.valid_q),
    .entry_pending  (u_buffer.pending_q),
    .entry_walked   (u_buffer.walked_q),
    .entry_leg      (u_buffer.leg_q),
    .entry_slot     (u_buffer.slot_q),
    .alloc_valid    (s2_valid && s2.entry_write && s2.alloc),
    .alloc_index    (s2.entry),
    .release_valid  (buf_release_valid),
    .release_index  (buf_release_index),
    .push           (push),
    .push_kind      (push_slot.walk.kind),
    .push_leg       (push_slot.walk.leg),
    .grant_rec      (grant_rec),
    .rec_killed     (rec_killed),
    .issue_hit      (issue_hit),
    .issue_open     (issue_open)
);
