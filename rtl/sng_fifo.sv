// Synchronous FIFO

module sng_fifo #(
    parameter  int unsigned WIDTH      = 64,
    parameter  int unsigned DEPTH      = 4,
    parameter  bit          RAM_BACKED = 1'b0,
    parameter  int unsigned CAPACITY   = RAM_BACKED ? DEPTH + 2 : DEPTH,
    localparam int unsigned ADDR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 3)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               full,
    output logic               out_valid,
    output logic [  WIDTH-1:0] out_data,
    input  logic               out_ready,
    output logic [COUNT_W-1:0] count
);

  logic               pop;
  // Entries counted where they sit, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] stored;
  /* verilator lint_on UNUSEDSIGNAL */

  if ((DEPTH < 2) || (CAPACITY < 1) || (CAPACITY > (RAM_BACKED ? DEPTH + 2 : DEPTH))) begin : g_size_check
    $error("DEPTH must be at least 2, and CAPACITY from 1 to what the storage holds");
  end

  assign pop = out_valid && out_ready;

  // Step a pointer round the storage
  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (ptr == ADDR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  if (RAM_BACKED) begin : g_ram
    logic [COUNT_W-1:0]            count_q;
    logic [COUNT_W-1:0]            ram_count_q;
    logic [ ADDR_W-1:0]            wr_ptr_q;
    logic [ ADDR_W-1:0]            rd_ptr_q;
    logic                          inflight_q;
    logic [        1:0]            stage_valid_q;
    logic [        1:0][WIDTH-1:0] stage_q;
    logic [  WIDTH-1:0]            ram_data;
    logic [        1:0]            kept;
    logic                          bypass;
    logic                          ram_write;
    logic                          ram_read;
    logic                          arrive;
    logic [  WIDTH-1:0]            arrival;

    // The output pair holds two entries beyond the RAM, but a read in flight can leave it one short while the
    // RAM is already full, so a capacity past DEPTH also needs the RAM's own count
    assign count = count_q;
    assign stored = ram_count_q + COUNT_W'(inflight_q) + COUNT_W'(stage_valid_q[0]) + COUNT_W'(stage_valid_q[1]);
    assign full = ((CAPACITY > DEPTH) && (ram_count_q == COUNT_W'(DEPTH))) || (count_q == COUNT_W'(CAPACITY));
    assign out_valid = stage_valid_q[0];
    assign out_data = stage_q[0];

    // Entries left in the output pair after this cycle's pop
    assign kept = 2'(stage_valid_q[0]) + 2'(stage_valid_q[1]) - 2'(pop);

    // Go straight to the output pair only when nothing older waits in the RAM
    assign bypass = push && (ram_count_q == '0) && !inflight_q && (kept < 2'd2);
    assign ram_write = push && !bypass;

    // Read ahead only when the word will find room in the output pair
    assign ram_read = (ram_count_q != '0) && ((kept + 2'(inflight_q)) < 2'd2);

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
        count_q     <= '0;
        ram_count_q <= '0;
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        inflight_q  <= 1'b0;
      end else begin
        count_q     <= count_q + COUNT_W'(push) - COUNT_W'(pop);
        ram_count_q <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        inflight_q <= ram_read;
      end
    end

    // Shift the output pair on a pop, then fill its first free place
    assign arrive  = inflight_q || bypass;
    assign arrival = inflight_q ? ram_data : push_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid_q <= '0;
      end else begin
        if (pop) begin
          stage_valid_q <= {1'b0, stage_valid_q[1]};
        end
        if (arrive) begin
          stage_valid_q[kept[0]] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pop) begin
        stage_q[0] <= stage_q[1];
      end
      if (arrive) begin
        stage_q[kept[0]] <= arrival;
      end
    end
  end else begin : g_flops
    logic [  WIDTH-1:0] mem_q    [DEPTH];
    logic [ ADDR_W-1:0] wr_ptr_q;
    logic [ ADDR_W-1:0] rd_ptr_q;
    logic [COUNT_W-1:0] count_q;

    assign full = (count_q == COUNT_W'(CAPACITY));
    assign out_valid = (count_q != '0);
    assign out_data = mem_q[rd_ptr_q];
    assign count = count_q;
    assign stored = count_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        count_q  <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        mem_q[wr_ptr_q] <= push_data;
      end
    end
  end

endmodule
