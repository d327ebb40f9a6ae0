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
    input logic [EV_SLICE_COUNT-1:0] events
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

endmodule

bind sng_leg_state sng_leg_state_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .scan_skip    (scan_advance && scan_hit),
    .scan_index   (scan_index),
    .resolve_issue(grant_res),
    .resolve_index(resolve_index),
    .resolve_kill (resolve_kill),
    .events       (events)
);
