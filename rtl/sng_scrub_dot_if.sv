// Basket recompute requests from the pass sequencer

interface sng_scrub_dot_if
  import sng_pkg::*;
  import sng_scrub_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic          start;
  logic          stop;
  scrub_basket_t word;
  logic          done;
  logic          order_error;
  logic          entry_error;
  logic          leg_error;
  logic          fx_error;
  scrub_sum_t    result;

  modport sequencer(
      output start,
      output stop,
      output word,
      input done,
      input order_error,
      input entry_error,
      input leg_error,
      input fx_error,
      input result
  );

endinterface
