// Register-block background port split over the banks

module sng_bg_split
  import sng_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          sng_bg_if.bank              host,
    input logic          [BANK_W-1:0] bank_sel,
          sng_bg_if.host              bank    [BANKS]
);

  logic                pending_q;
  logic    [BANKS-1:0] rsp_valid;
  bg_rsp_t [BANKS-1:0] rsp_data;
  logic    [BANKS-1:0] req_ready;

  // Steer the request to the selected bank, one access at a time
  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    assign bank[index].req_valid = host.req_valid && !pending_q && (bank_sel == BANK_W'(index));
    assign bank[index].req = host.req;
    assign req_ready[index] = bank[index].req_ready;
    assign rsp_valid[index] = bank[index].rsp_valid;
    assign rsp_data[index] = bank[index].rsp;
  end

  assign host.req_ready = !pending_q && req_ready[bank_sel];

  // Hold further requests until the response returns, so responses never meet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (host.req_valid && host.req_ready) begin
      pending_q <= 1'b1;
    end else if (|rsp_valid) begin
      pending_q <= 1'b0;
    end
  end

  // Return the one response
  always_comb begin
    host.rsp_valid = |rsp_valid;
    host.rsp = '0;
    for (int index = 0; index < BANKS; index++) begin
      if (rsp_valid[index]) begin
        host.rsp = rsp_data[index];
      end
    end
  end

endmodule
