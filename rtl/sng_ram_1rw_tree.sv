// Single-port RAM with a registered tree

module sng_ram_1rw_tree #(
    parameter  int unsigned DEPTH  = 32768,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned GROUPS = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic              clear,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned GROUP_DEPTH = DEPTH / GROUPS;
  localparam int unsigned GROUP_ADDR_W = $clog2(GROUP_DEPTH);
  localparam int unsigned GROUP_SEL_W = ADDR_W - GROUP_ADDR_W;

  // Register the request once
  // The address, data and write enable load in every cycle, to keep the request's own enable off their path. Only
  // the groups look at them, and only when req_en_q is set.
  logic              req_en_q;
  logic              req_clear_q;
  logic              req_we_q;
  logic [ADDR_W-1:0] req_addr_q;
  logic [ WIDTH-1:0] req_data_q;
  logic              tile_read_q;
  logic              group_read_q;
  logic              merge_read_q;

  always_ff @(posedge clk) begin
    req_clear_q <= clear;
    req_we_q    <= we;
    req_addr_q  <= addr;
    req_data_q  <= wr_data;
  end

  // Track a read through the tree
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_en_q     <= 1'b0;
      tile_read_q  <= 1'b0;
      group_read_q <= 1'b0;
      merge_read_q <= 1'b0;
    end else begin
      req_en_q     <= en;
      tile_read_q  <= req_en_q && !req_we_q;
      group_read_q <= tile_read_q;
      merge_read_q <= group_read_q;
    end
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

    // A clear writes its address in every group at once
    assign hit = req_en_q && (req_clear_q || (req_addr_q[ADDR_W-1:GROUP_ADDR_W] == GROUP_SEL_W'(group)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_en_q[group]  <= 1'b0;
        group_hit_q[group] <= 1'b0;
      end else begin
        group_en_q[group]  <= hit;
        group_hit_q[group] <= group_en_q[group] && !group_we_q[group];
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        group_we_q[group]   <= req_we_q;
        group_addr_q[group] <= req_addr_q[GROUP_ADDR_W-1:0];
        group_data_q[group] <= req_data_q;
      end
    end

    // Register the group's read word, zero when the group was not read
    always_ff @(posedge clk) begin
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

`ifdef SYNTHESIS
  localparam int unsigned TILE_DEPTH = 256;
  localparam int unsigned TILE_ADDR_W = 8;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned GROUP_ROWS = GROUP_DEPTH / TILE_DEPTH;
  localparam int unsigned ROW_SEL_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1;

  // Serve each group from its own tiles
  for (genvar group = 0; group < GROUPS; group++) begin : g_tiles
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

    assign group_rd_data[group] = tile_data[row_q][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  // Serve every enabled group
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

endmodule
