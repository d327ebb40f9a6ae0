// Lane record queue

module sng_lane_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready
);

  localparam int unsigned STAGE_ENTRIES = 2;

  logic [      COUNT_W-1:0]            count_q;
  logic [      COUNT_W-1:0]            ram_count_q;
  logic [       ADDR_W-1:0]            wr_ptr_q;
  logic [       ADDR_W-1:0]            rd_ptr_q;
  logic                                rd_pending_q;
  logic [              1:0]            stage_count_q;
  logic [STAGE_ENTRIES-1:0][WIDTH-1:0] stage_q;

  logic                                pop;
  logic                                bypass;
  logic                                ram_write;
  logic                                ram_read;
  logic                                stage_fill;
  logic [        WIDTH-1:0]            stage_fill_data;
  logic [        WIDTH-1:0]            ram_data;
  logic [              1:0]            stage_kept;
  logic [              1:0]            stage_next;

  assign full = count_q == COUNT_W'(DEPTH);
  assign out_valid = stage_count_q != '0;
  assign out_data = stage_q[0];
  assign pop = out_valid && out_ready;

  // Steer a push past the memory while nothing older is stored or in flight
  assign stage_kept = stage_count_q - 2'(pop);
  assign bypass = push && ram_count_q == '0 && !rd_pending_q && stage_kept < 2'(STAGE_ENTRIES);
  assign ram_write = push && !bypass;
  assign stage_fill = rd_pending_q || bypass;
  assign stage_fill_data = rd_pending_q ? ram_data : push_data;
  assign stage_next = stage_kept + 2'(stage_fill);

  // Read ahead only when the word will find room in the output stage
  assign ram_read = ram_count_q != '0 && stage_next < 2'(STAGE_ENTRIES);

  sng_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_data),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= '0;
      ram_count_q   <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      rd_pending_q  <= 1'b0;
      stage_count_q <= '0;
    end else begin
      count_q       <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      ram_count_q   <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      wr_ptr_q      <= wr_ptr_q + ADDR_W'(ram_write);
      rd_ptr_q      <= rd_ptr_q + ADDR_W'(ram_read);
      rd_pending_q  <= ram_read;
      stage_count_q <= stage_next;
    end
  end

  // Shift the output stage and append the arriving word
  always_ff @(posedge clk) begin
    if (pop) begin
      stage_q[0] <= stage_q[1];
    end
    if (stage_fill) begin
      stage_q[stage_kept[0]] <= stage_fill_data;
    end
  end

endmodule
