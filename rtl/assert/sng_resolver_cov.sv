// Resolver event cover points

module sng_resolver_cov
  import sng_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [EV_OUT_COUNT-1:0] events
);

  // Messages sent and blocked triggers
  covergroup cg_out_event with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins trigger = {EV_OUT_TRIGGER};
      bins commit = {EV_OUT_COMMIT};
      bins kill = {EV_OUT_KILL};
      bins blocked = {EV_OUT_BLOCKED};
    }
  endgroup

  cg_out_event u_event = new();

  // Sample every raised event
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned reason = 0; reason < EV_OUT_COUNT; reason++) begin
        if (events[reason]) begin
          u_event.sample(reason);
        end
      end
    end
  end

endmodule

bind sng_resolver sng_resolver_cov u_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);
