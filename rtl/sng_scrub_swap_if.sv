// Pass steps seen by the weight swap

interface sng_scrub_swap_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                run_swap;
  logic                run_scrub;
  logic                opened;
  logic                step;
  logic [BASKET_W-1:0] basket;
  logic [BASKET_W-1:0] next;
  logic                active;
  logic                swapping;
  logic [         0:0] set;

  modport sequencer(
      output run_swap,
      output run_scrub,
      output opened,
      output step,
      output basket,
      output next,
      input active,
      input swapping,
      input set
  );

  modport swap(
      input run_swap,
      input run_scrub,
      input opened,
      input step,
      input basket,
      input next,
      output active,
      output swapping,
      output set
  );

endinterface
