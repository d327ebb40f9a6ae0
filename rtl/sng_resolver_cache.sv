// Product cache with forwarding

module sng_resolver_cache
  import sng_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  sweeping,
    input  logic [ROW_W-1:0]                      sweep_row,

    // Row of the evaluation that holds the merge stage next cycle
    input  logic [ROW_W-1:0]                      read_row,

    // Evaluation in the merge stage, and its write of the merged row
    input  logic [ROW_W-1:0]                      row,
    input  logic [GROUP_W-1:0]                    group,
    input  logic                                  clear_groups,
    input  logic [CONV_W-1:0]                     bid,
    input  logic [CONV_W-1:0]                     ask,
    input  logic                                  write,
    output logic [FX_GROUPS-1:0][CONV_W-1:0]      others_bid,
    output logic [FX_GROUPS-1:0][CONV_W-1:0]      others_ask
);

  typedef logic [FX_GROUPS-1:0][1:0][CONV_W-1:0] cache_row_t;

  localparam int unsigned CACHE_W = $bits(cache_row_t);

  cache_row_t       stored;
  cache_row_t       merged;
  logic             ram_write;
  logic [ROW_W-1:0] ram_row;
  cache_row_t       ram_data;

  // Sweep to zero after reset, then write each evaluation's merged row
  always_comb begin
    ram_write = write;
    ram_row   = row;
    ram_data  = merged;
    if (sweeping) begin
      ram_write = 1'b1;
      ram_row   = sweep_row;
      ram_data  = '0;
    end
  end

  sng_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CACHE_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (!sweeping),
      .rd_addr(read_row),
      .rd_data(stored),
      .wr_en  (ram_write),
      .wr_addr(ram_row),
      .wr_data(ram_data)
  );

  // The read of a row written in the same cycle returns the old word. Keep that write's change and apply it to
  // the word in the next cycle instead of holding the whole row.
  logic               forward;
  logic [GROUP_W-1:0] forward_group;
  logic               forward_clear;
  logic [ CONV_W-1:0] forward_bid;
  logic [ CONV_W-1:0] forward_ask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward <= 1'b0;
    end else begin
      forward <= write && !sweeping && (row == read_row);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      forward_group <= group;
      forward_clear <= clear_groups;
      forward_bid   <= bid;
      forward_ask   <= ask;
    end
  end

  // Merge the forwarded change, then this evaluation's own. The margins read the other groups apart from the
  // new product, which comes late and reaches them as rows of its own.
  cache_row_t current;
  cache_row_t others;

  always_comb begin
    for (int index = 0; index < FX_GROUPS; index++) begin
      current[index] = stored[index];
      if (forward && (forward_group == GROUP_W'(index))) begin
        current[index] = {forward_ask, forward_bid};
      end else if (forward && forward_clear) begin
        current[index] = '0;
      end

      others[index] = current[index];
      if ((group == GROUP_W'(index)) || clear_groups) begin
        others[index] = '0;
      end

      merged[index] = others[index];
      if (group == GROUP_W'(index)) begin
        merged[index] = {ask, bid};
      end

      others_bid[index] = others[index][0];
      others_ask[index] = others[index][1];
    end
  end

endmodule
