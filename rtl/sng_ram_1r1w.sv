// One-read one-write RAM wrapper

module sng_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef SYNTHESIS
  localparam int unsigned MACRO_THRESHOLD_BITS = 4096;

  // Build every array from 64-deep tiles. The pins of the 128-deep tile sit too close to its power straps for the
  // router, which left violations at them in the accumulator bank, the symbol lookup and the leg state.
  localparam int unsigned TILE_DEPTH = 64;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = 6;
  localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_THRESHOLD_BITS;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

    localparam int unsigned ROW_SLOTS = 1 << ROW_SEL_W;

    // Rows past the last tile read as zero, so every row index selects a defined word
    logic [ROW_SLOTS-1:0][TILE_COLS*TILE_WIDTH-1:0] tile_data;

    for (genvar row = TILE_ROWS; row < ROW_SLOTS; row++) begin : g_pad
      assign tile_data[row] = '0;
    end
    logic [TILE_COLS*TILE_WIDTH-1:0] wr_data_wide;
    logic [           ROW_SEL_W-1:0] rd_row_q;

    assign wr_data_wide = {{(TILE_COLS * TILE_WIDTH - WIDTH) {1'b0}}, wr_data};

    // Widen the addresses to a row and a tile address, so a shallow array drives no tile address pin from x
    localparam int unsigned WIDE_ADDR_W = ROW_SEL_W + TILE_ADDR_W;

    logic [WIDE_ADDR_W-1:0] rd_addr_wide;
    logic [WIDE_ADDR_W-1:0] wr_addr_wide;
    logic [  ROW_SEL_W-1:0] rd_row;
    logic [  ROW_SEL_W-1:0] wr_row;

    assign rd_addr_wide = WIDE_ADDR_W'(rd_addr);
    assign wr_addr_wide = WIDE_ADDR_W'(wr_addr);
    assign rd_row = rd_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];
    assign wr_row = wr_addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];

    // Track the row that the last read addressed
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        fakeregfile_64x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_SEL_W'(row))),
            .raddr_in (rd_addr_wide[TILE_ADDR_W-1:0]),
            .rdata_out(tile_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (wr_en && (wr_row == ROW_SEL_W'(row))),
            .waddr_in (wr_addr_wide[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end

    assign rd_data = tile_data[rd_row_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  // Read returns the old word when both ports meet on one address
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end
`endif

endmodule
