// Symbol lookup event cover points

module sng_symbol_lookup_cov
  import sng_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [EV_SLICE_COUNT-1:0] events
);

  // Lookup misses and failed inserts
  covergroup cg_lookup_event with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins lookup_miss = {EV_SLICE_LOOKUP_MISS}; bins insert_fail = {EV_SLICE_INSERT_FAIL};
    }
  endgroup

  cg_lookup_event u_event = new();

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

endmodule

bind sng_symbol_lookup sng_symbol_lookup_cov u_cov (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);
