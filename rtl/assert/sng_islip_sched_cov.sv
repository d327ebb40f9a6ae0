// iSLIP scheduler cover points

module sng_islip_sched_cov #(
    parameter int unsigned INPUTS  = 8,
    parameter int unsigned OUTPUTS = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [INPUTS-1:0][OUTPUTS-1:0] accept2
);

  int unsigned second_count;

  // Second-iteration matches in one cycle
  covergroup cg_islip_match with function sample (int unsigned second);
    cp_second: coverpoint second {bins one = {1}; bins several = {[2 : OUTPUTS]};}
  endgroup

  cg_islip_match u_match = new();

  // Count the second-iteration matches
  always_comb begin
    second_count = 0;
    for (int unsigned index = 0; index < INPUTS; index++) begin
      second_count += $countones(accept2[index]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && second_count != 0) begin
      u_match.sample(second_count);
    end
  end

  // A match made in the second iteration
  c_second_iteration :
  cover property (@(posedge clk) disable iff (!rst_n) |accept2);

endmodule

bind sng_islip_sched sng_islip_sched_cov #(
    .INPUTS (INPUTS),
    .OUTPUTS(OUTPUTS)
) u_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .accept2(accept2)
);
