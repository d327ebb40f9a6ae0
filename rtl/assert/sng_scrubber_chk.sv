// Scrubber checks

module sng_scrubber_chk
  import sng_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    input logic                              host_req_valid,
    input logic                              host_req_ready,
    input logic                              host_rsp_valid,
    input logic                              bg_valid,
    input logic                              bg_granted,
    input logic                              bg_answer,
    input bg_req_t                           bg_req,
    input logic    [        BANK_W-1:0]      bank_sel,
    input logic                              fix_valid,
    input logic                              fix_taken,
    input fix_t                              fix,
    input logic    [       BASKETS-1:0]      set_sel,
    input logic                              swap_active,
    input logic                              mark_step,
    input logic                              basket_step,
    input logic                              barrier_clear,
    input logic                              spoiled,
    input logic    [EV_SCRUB_COUNT-1:0]      events,
    input logic    [        SLICES-1:0]      leg_req_valid,
    input logic    [        SLICES-1:0]      leg_req_ready,
    input logic    [         LEG_W-1:0]      leg_req_leg,
    input logic    [        SLICES-1:0]      leg_rsp_valid,
    input logic    [        SLICES-1:0][2:0] leg_held,
    input logic    [        SLICES-1:0][2:0] leg_answered,
    input logic    [   SCRUB_LEN_W-1:0]      summed,
    input logic    [   SCRUB_LEN_W-1:0]      total
);

  localparam int unsigned ROB_DEPTH = 4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Host port
  a_host_after_init :
  assert property (host_req_ready |-> init_done);
  a_host_answer :
  assert property (host_req_valid && host_req_ready |=> host_rsp_valid);
  a_host_no_extra :
  assert property (!(host_req_valid && host_req_ready) |=> !host_rsp_valid);

  // Background requests, one at a time and held until taken
  logic bg_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg_open_q <= 1'b0;
    end else if (bg_granted) begin
      bg_open_q <= 1'b1;
    end else if (bg_answer) begin
      bg_open_q <= 1'b0;
    end
  end

  a_bg_hold :
  assert property (bg_valid && !bg_granted |=> bg_valid && $stable(bg_req) && $stable(bank_sel));
  a_bg_single :
  assert property (bg_valid |-> !bg_open_q);
  a_bg_expected :
  assert property (bg_answer |-> bg_open_q);

  // Corrections
  a_fix_hold :
  assert property (fix_valid && !fix_taken |=> fix_valid && $stable(fix) && $stable(bank_sel));
  a_fix_own_bank :
  assert property (fix_valid |-> basket_bank(fix.basket) == bank_sel);
  a_fix_not_spoiled :
  assert property (fix_valid |-> !spoiled);
  a_fix_alone :
  assert property (fix_valid |-> !bg_valid && !bg_open_q);

  // Weight sets move only while a basket is marked
  a_set_moves_on_mark :
  assert property (!$stable(set_sel) |-> $past(mark_step) && $past(swap_active));
  a_set_one_basket :
  assert property (!$stable(set_sel) |-> $onehot(set_sel ^ $past(set_sel)));
  if (!SHADOW_EN) begin : g_no_shadow
    a_no_shadow :
    assert property ((set_sel == '0) && !swap_active);
  end

  // The basket is read only after the first drain
  a_barrier_before_read :
  assert property (basket_step |-> barrier_clear);

  // One outcome per check
  a_swap_event_at_end :
  assert property (events[EV_SCRUB_SWAP] |-> !swap_active && $past(swap_active));
  a_outcome_exclusive :
  assert property ($onehot0(
      {events[EV_SCRUB_PASS], events[EV_SCRUB_CORRECT], events[EV_SCRUB_RETRY]}
  ));

  // Leg reads: held until taken, answered only when asked, queues within depth
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_leg_hold :
    assert property (leg_req_valid[slice] && !leg_req_ready[slice] |=>
        leg_req_valid[slice] && $stable(
        leg_req_leg
    ));
    a_leg_expected :
    assert property (leg_rsp_valid[slice] |-> leg_answered[slice] < leg_held[slice]);
    a_leg_depth :
    assert property (32'(leg_held[slice]) <= ROB_DEPTH);
  end

  a_summed_bound :
  assert property (summed <= total);

endmodule

bind sng_scrubber sng_scrubber_chk #(
    .SHADOW_EN(SHADOW_EN)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .host_req_valid(host.req_valid),
    .host_req_ready(host.req_ready),
    .host_rsp_valid(host.rsp_valid),
    .bg_valid      (bg_valid_q),
    .bg_granted    (bg_granted),
    .bg_answer     (bg_answer),
    .bg_req        (bg_req_q),
    .bank_sel      (bank_sel),
    .fix_valid     (fix_valid_q),
    .fix_taken     (fix_taken),
    .fix           (fix_q),
    .set_sel       (wset.set_sel),
    .swap_active   (wset.swap_active),
    .mark_step     (state_q == ST_MARK),
    .basket_step   (state_q == ST_BASKET),
    .barrier_clear (barrier_clear),
    .spoiled       (spoiled_q),
    .events        (events),
    .leg_req_valid (u_dot.req_valid),
    .leg_req_ready (u_dot.req_ready),
    .leg_req_leg   (u_dot.head.leg[sng_pkg::LEG_W-1:0]),
    .leg_rsp_valid (u_dot.rsp_valid),
    .leg_held      (u_dot.held_q),
    .leg_answered  (u_dot.answered_q),
    .summed        (u_dot.summed_q),
    .total         (u_dot.total_q)
);
