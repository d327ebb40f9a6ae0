// Bank check port stall

module sng_fix_stall
  import sng_pkg::*;
();

  // Set by the test, one bit a bank
  logic [BANKS-1:0] stall;

  initial stall = '0;

  // Hold each stalled bank's check port not ready
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always @(stall[bank]) begin
      if (stall[bank]) force sng_top.bank_fix[bank].req_ready = 1'b0;
      else release sng_top.bank_fix[bank].req_ready;
    end
  end

endmodule

bind sng_top sng_fix_stall u_fix_stall ();
