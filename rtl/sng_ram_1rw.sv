// Single-port RAM wrapper

module sng_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned GROUPS = 0,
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

  if (USE_MACRO && (GROUPS == 0)) begin : g_macro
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
  end else if (GROUPS == 0) begin : g_flops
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
  if (GROUPS == 0) begin : g_model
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
`endif

  if (GROUPS > 0) begin : g_tree
    localparam int unsigned GROUP_DEPTH = DEPTH / GROUPS;
    localparam int unsigned GROUP_ADDR_W = $clog2(GROUP_DEPTH);
    localparam int unsigned GROUP_SEL_W = ADDR_W - GROUP_ADDR_W;

    // Register the request once
    // The address, data and write enable load in every cycle, to keep the request's own enable off their path. Only
    // the groups look at them, and only when req_en_q is set.
    logic              req_en_q;
    logic              req_we_q;
    logic [ADDR_W-1:0] req_addr_q;
    logic [ WIDTH-1:0] req_data_q;
    logic              req_read;
    logic              tile_read_q;
    logic              group_read_q;
    logic              merge_read_q;

    always_ff @(posedge clk) begin
      req_en_q   <= en;
      req_we_q   <= we;
      req_addr_q <= addr;
      req_data_q <= wr_data;
    end

    // Track a read through the tree
    assign req_read = req_en_q && !req_we_q;

    always_ff @(posedge clk) begin
      tile_read_q  <= req_read;
      group_read_q <= tile_read_q;
      merge_read_q <= group_read_q;
    end

    // Copy the request into each group next to its tiles
    // Each copy loads only for its own group, so synthesis keeps one register per group
    logic [GROUPS-1:0]                   group_en_q;
    logic [GROUPS-1:0]                   group_we_q;
    logic [GROUPS-1:0][GROUP_ADDR_W-1:0] group_addr_q;
    logic [GROUPS-1:0][       WIDTH-1:0] group_data_q;
    logic [GROUPS-1:0]                   group_hit_q;
    logic [GROUPS-1:0][       WIDTH-1:0] group_rd_data;
    logic [GROUPS-1:0][       WIDTH-1:0] group_out_q;
    logic [ WIDTH-1:0]                   merged;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic hit;

      assign hit = req_en_q && (req_addr_q[ADDR_W-1:GROUP_ADDR_W] == GROUP_SEL_W'(group));

      always_ff @(posedge clk) begin
        group_en_q[group] <= hit;
        if (hit) begin
          group_we_q[group]   <= req_we_q;
          group_addr_q[group] <= req_addr_q[GROUP_ADDR_W-1:0];
          group_data_q[group] <= req_data_q;
        end
      end

      // Register the group's read word, zero when the group was not read
      always_ff @(posedge clk) begin
        group_hit_q[group] <= group_en_q[group] && !group_we_q[group];
        group_out_q[group] <= group_hit_q[group] ? group_rd_data[group] : '0;
      end
    end

    // Merge the group words
    always_comb begin
      merged = '0;
      for (int group = 0; group < GROUPS; group++) begin
        merged = merged | group_out_q[group];
      end
    end

    // Keep the last read word through writes and idle cycles
    always_ff @(posedge clk) begin
      if (merge_read_q) begin
        rd_data <= merged;
      end
    end

    // Serve the group that holds the request, as only one group is enabled in a cycle
`ifdef SYNTHESIS
    if (USE_MACRO) begin : g_macro
      localparam int unsigned GROUP_ROWS = GROUP_DEPTH / TILE_DEPTH;
      localparam int unsigned ROW_SEL_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [          GROUP_ROWS-1:0][TILE_COLS*TILE_WIDTH-1:0] tile_data;
        logic [TILE_COLS*TILE_WIDTH-1:0]                           wr_data_wide;
        logic [           ROW_SEL_W-1:0]                           row;
        logic [           ROW_SEL_W-1:0]                           row_q;

        assign wr_data_wide = {{(TILE_COLS * TILE_WIDTH - WIDTH) {1'b0}}, group_data_q[group]};
        assign row = ROW_SEL_W'(group_addr_q[group] >> TILE_ADDR_W);

        always_ff @(posedge clk) begin
          if (group_en_q[group]) begin
            row_q <= row;
          end
        end

        for (genvar tile_row = 0; tile_row < GROUP_ROWS; tile_row++) begin : g_row
          for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
            if (WIDE_TILE) begin : g_wide
              fakeram7_256x256 u_tile (
                  .clk    (clk),
                  .ce_in  (group_en_q[group] && (row == ROW_SEL_W'(tile_row))),
                  .we_in  (group_we_q[group]),
                  .addr_in(group_addr_q[group][TILE_ADDR_W-1:0]),
                  .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                  .rd_out (tile_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
              );
            end else begin : g_narrow
              fakeram_256x64 u_tile (
                  .clk    (clk),
                  .ce_in  (group_en_q[group] && (row == ROW_SEL_W'(tile_row))),
                  .we_in  (group_we_q[group]),
                  .addr_in(group_addr_q[group][TILE_ADDR_W-1:0]),
                  .wd_in  (wr_data_wide[col*TILE_WIDTH+:TILE_WIDTH]),
                  .rd_out (tile_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
              );
            end
          end
        end

        assign group_rd_data[group] = tile_data[row_q][WIDTH-1:0];
      end
    end else begin : g_flops
      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge clk) begin
        for (int group = 0; group < GROUPS; group++) begin
          if (group_en_q[group]) begin
            if (group_we_q[group]) begin
              mem[{GROUP_SEL_W'(group), group_addr_q[group]}] <= group_data_q[group];
            end else begin
              group_rd_data[group] <= mem[{GROUP_SEL_W'(group), group_addr_q[group]}];
            end
          end
        end
      end
    end
`else
    always_ff @(posedge clk) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (group_en_q[group]) begin
          if (group_we_q[group]) begin
            mem[{GROUP_SEL_W'(group), group_addr_q[group]}] <= group_data_q[group];
          end else begin
            group_rd_data[group] <= mem[{GROUP_SEL_W'(group), group_addr_q[group]}];
          end
        end
      end
    end
`endif
  end

endmodule
