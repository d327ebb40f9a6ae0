// Single-port RAM wrapper

module sng_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  localparam int unsigned MACRO_THRESHOLD_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_THRESHOLD_BITS;
  localparam bit WIDE_TILE = WIDTH > 64;
  localparam int unsigned TILE_DEPTH = 256;
  localparam int unsigned TILE_ADDR_W = 8;
  localparam int unsigned TILE_WIDTH = WIDE_TILE ? 256 : 64;
  localparam int unsigned TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

    localparam int unsigned ROW_SLOTS = 1 << ROW_SEL_W;

    // Rows past the last tile read as zero, so every row index selects a defined word
    logic [ROW_SLOTS-1:0][TILE_COLS*TILE_WIDTH-1:0] tile_data;

    for (genvar row = TILE_ROWS; row < ROW_SLOTS; row++) begin : g_pad
      assign tile_data[row] = '0;
    end
    logic [TILE_COLS*TILE_WIDTH-1:0] wr_data_wide;
    logic [           ROW_SEL_W-1:0] row_q;

    assign wr_data_wide = {{(TILE_COLS * TILE_WIDTH - WIDTH) {1'b0}}, wr_data};

    // Widen the address to a row and a tile address, so a shallow array drives no tile address pin from x
    localparam int unsigned WIDE_ADDR_W = ROW_SEL_W + TILE_ADDR_W;

    logic [WIDE_ADDR_W-1:0] addr_wide;
    logic [  ROW_SEL_W-1:0] addr_row;

    assign addr_wide = WIDE_ADDR_W'(addr);
    assign addr_row  = addr_wide[WIDE_ADDR_W-1:TILE_ADDR_W];

    // Track the row of the last access
    always_ff @(posedge clk) begin
      if (en) begin
        row_q <= addr_row;
      end
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        if (WIDE_TILE) begin : g_wide
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (en && (addr_row == ROW_SEL_W'(row))),
              .we_in  (we),
              .addr_in(addr_wide[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_narrow
          fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  (en && (addr_row == ROW_SEL_W'(row))),
              .we_in  (we),
              .addr_in(addr_wide[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign rd_data = tile_data[row_q][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wr_data;
        end else begin
          rd_data <= mem[addr];
        end
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  // A write cycle leaves the read data unchanged
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end
`endif

endmodule
