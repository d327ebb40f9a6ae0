// Scrubber cover points

module sng_scrubber_cov
  import sng_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [EV_SCRUB_COUNT-1:0] events,
    input logic                      hold
);

  // Outcome of each pass
  covergroup cg_scrub_outcome with function sample (int unsigned outcome);
    cp_outcome: coverpoint outcome {
      bins clean = {EV_SCRUB_PASS};
      bins corrected = {EV_SCRUB_CORRECT};
      bins retried = {EV_SCRUB_RETRY};
      bins swap = {EV_SCRUB_SWAP};
      bins out_of_order = {EV_SCRUB_ORDER};
    }
  endgroup

  cg_scrub_outcome u_outcome = new();

  // Sample every outcome raised
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned outcome = 0; outcome < EV_SCRUB_COUNT; outcome++) begin
        if (events[outcome]) begin
          u_outcome.sample(outcome);
        end
      end
    end
  end

  // Table command held over a check
  c_command_held :
  cover property (@(posedge clk) disable iff (!rst_n) hold ##1 !hold);

endmodule

bind sng_scrubber sng_scrubber_cov u_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events),
    .hold  (note.hold)
);
