// Trigger queue of one resolver lane

module sng_trigger_queue
  import sng_pkg::*;
  import sng_resolver_pkg::*;
#(
    parameter int unsigned DEPTH = TRIG_FIFO_DEPTH
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        push,
    input  trig_entry_t push_entry,
    output logic        full,
    output logic        head_valid,
    output trig_entry_t head,
    input  logic        pop_side,
    input  logic        pop_entry
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic        [COUNT_W-1:0] ram_count;
  logic        [ ADDR_W-1:0] wr_ptr;
  logic        [ ADDR_W-1:0] rd_ptr;
  logic                      inflight;
  logic        [        1:0] out_valid;
  trig_entry_t [        1:0] out_entry;
  trig_entry_t               ram_rd_data;

  logic        [        1:0] kept;
  logic                      bypass;
  logic                      ram_push;
  logic                      ram_read;

  assign full       = (ram_count == COUNT_W'(DEPTH));
  assign head_valid = out_valid[0];
  assign head       = out_entry[0];

  // Entries left in the output pair after this cycle's pop
  assign kept       = 2'(out_valid[0]) + 2'(out_valid[1]) - 2'(pop_entry);

  // Go straight to the output pair only when nothing older waits in the RAM
  assign bypass     = push && (ram_count == '0) && !inflight && (kept < 2'd2);
  assign ram_push   = push && !bypass;
  assign ram_read   = (ram_count != '0) && ((kept + 2'(inflight)) < 2'd2);

  sng_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(TRIG_ENTRY_W)
  ) u_entries (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_push),
      .wr_addr(wr_ptr),
      .wr_data(push_entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_count <= '0;
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      inflight  <= 1'b0;
    end else begin
      ram_count <= ram_count + COUNT_W'(ram_push) - COUNT_W'(ram_read);
      if (ram_push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (ram_read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      inflight <= ram_read;
    end
  end

  // Output pair: shift on a full pop, then fill the first free place
  logic        arrive;
  trig_entry_t arrival;

  assign arrive  = inflight || bypass;
  assign arrival = inflight ? ram_rd_data : push_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      if (pop_entry) begin
        out_valid <= {1'b0, out_valid[1]};
      end
      if (arrive) begin
        out_valid[kept[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_entry) begin
      out_entry[0] <= out_entry[1];
    end else if (pop_side) begin
      out_entry[0].buy <= 1'b0;
    end
    if (arrive) begin
      out_entry[kept[0]] <= arrival;
    end
  end

endmodule
