// Scrub pass reads of the scrubber tables

interface sng_scrub_read_if
  import sng_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic          [             0:0] set;
  logic          [    BASKET_W-1:0] basket;
  logic                             word_read;
  logic                             word_grant;
  scrub_basket_t                    word;
  logic                             word_bad;
  logic                             list_valid;
  logic          [SCRUB_ADDR_W-1:0] list_addr;
  logic                             list_grant;
  scrub_entry_t                     list_data;
  logic                             list_bad;

  modport tables(
      input set,
      input basket,
      input word_read,
      output word_grant,
      output word,
      output word_bad,
      input list_valid,
      input list_addr,
      output list_grant,
      output list_data,
      output list_bad
  );

  modport sequencer(output set, output basket, output word_read, input word_grant, input word, input word_bad);

endinterface
