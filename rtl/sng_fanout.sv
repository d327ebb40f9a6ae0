// Fan-out engine

module sng_fanout
  import sng_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input  logic              clk,
    input  logic              rst_n,
           sng_ctl_if.unit    ctl,
    input  cfg_t              cfg,
           sng_stream_if.dst  walk_in,
           sng_stream_if.src  upd_out  [2],
           sng_host_if.unit   host,
           sng_wset_if.engine wset,
           sng_drain_if.unit  drain,
           sng_ecc_if.unit    ecc,
    output logic              init_done
);

  localparam int unsigned SETS = SHADOW_EN ? 2 : 1;
  localparam int unsigned ROW_BITS = $bits(list_row_t);
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PORT_DEPTH = 8;
  localparam int unsigned IN_FLIGHT = 4;
  localparam int unsigned STARVE_W = 4;

  walk_t                                     queue_q        [QUEUE_DEPTH];
  logic      [QUEUE_PTR_W-1:0]               queue_rd_q;
  logic      [QUEUE_PTR_W-1:0]               queue_wr_q;
  logic      [QUEUE_CNT_W-1:0]               queue_count_q;
  logic                                      queue_push;
  logic                                      queue_pop;
  walk_t                                     next_walk;
  logic                                      next_valid;
  logic                                      take;

  // Walker
  logic                                      init_q;
  logic                                      active_q;
  walk_t                                     walk_q;
  logic                                      set_q;
  logic                                      swap_q;
  logic      [ LIST_ROW_W-1:0]               row_q;
  logic      [ LIST_LEN_W-1:0]               rows_left_q;
  logic                                      odd_q;
  logic                                      step;
  logic                                      list_done;
  logic                                      finish;
  logic                                      first_set;
  logic      [  IN_FLIGHT-1:0]               flight_q;
  logic      [            2:0]               flight_count;
  logic      [            1:0][         3:0] port_queued;
  logic                                      credit_ok;

  // Row read
  logic      [       SETS-1:0]               ram_en;
  logic      [       SETS-1:0]               ram_we;
  logic      [ LIST_ROW_W-1:0]               ram_addr;
  logic      [       SETS-1:0][ROW_BITS-1:0] ram_rd_data;
  logic                                      read_valid_q;
  walk_t                                     read_walk_q;
  logic                                      read_set_q;
  logic                                      read_swap_q;
  logic      [            1:0]               read_entries_q;

  // Registered row
  logic                                      row_valid_q;
  walk_t                                     row_walk_q;
  logic                                      row_set_q;
  logic                                      row_swap_q;
  logic      [            1:0]               row_entries_q;
  list_row_t                                 row_data_q;
  logic      [            1:0]               keep;

  // Host window
  host_req_t                                 host_req;
  logic                                      host_set;
  logic                                      host_error;
  logic                                      host_turn;
  logic                                      host_grant;
  logic      [   STARVE_W-1:0]               host_wait_q;
  logic                                      host_read_q;
  logic                                      host_set_q;
  logic                                      host_error_q;
  logic                                      host_done_q;

  logic      [            1:0][  EPOCHS-1:0] port_busy;
  logic      [     EPOCHS-1:0]               walk_busy;
  logic                                      unused;

  assign init_done = init_q;
  assign host_req  = host.req;
  assign unused    = ^{read_walk_q.leg, read_walk_q.list, row_walk_q.leg, row_walk_q.list};

  // Come out of reset with nothing to clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b0;
    end else begin
      init_q <= 1'b1;
    end
  end

  // Queue walk requests in arrival order, bypassing an empty queue
  assign next_valid    = queue_count_q != '0 || walk_in.valid;
  assign next_walk     = (queue_count_q != '0) ? queue_q[queue_rd_q] : walk_in.data;
  assign walk_in.ready = init_q && queue_count_q != QUEUE_CNT_W'(QUEUE_DEPTH);
  assign take          = init_q && next_valid && (!active_q || finish);
  assign queue_pop     = take && queue_count_q != '0;
  assign queue_push    = walk_in.valid && walk_in.ready && !(take && queue_count_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_wr_q] <= walk_in.data;
    end
  end

  // Issue a row when both output queues can hold everything in flight, so the multipliers never stall
  assign flight_count = 3'(flight_q[0]) + 3'(flight_q[1]) + 3'(flight_q[2]) + 3'(flight_q[3]);
  assign credit_ok = 32'(port_queued[0]) + 32'(flight_count) < PORT_DEPTH &&
      32'(port_queued[1]) + 32'(flight_count) < PORT_DEPTH;

  // Give the host one cycle after 15 cycles of waiting
  assign host_turn = host.req_valid && init_q &&
      (host_wait_q == '1 || !(active_q && rows_left_q != '0 && credit_ok));

  assign step = active_q && rows_left_q != '0 && credit_ok && !host_turn;
  assign host_grant = host_turn;
  assign list_done = active_q && (rows_left_q == '0 || (step && rows_left_q == LIST_LEN_W'(1)));
  assign finish = list_done && !(swap_q && !set_q);

  // Walk the current set, or list 0 then list 1 during a swap
  assign first_set = SHADOW_EN && !wset.swap_active && wset.set_sel[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (take) begin
      active_q <= 1'b1;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      walk_q      <= next_walk;
      swap_q      <= SHADOW_EN && wset.swap_active;
      set_q       <= first_set;
      row_q       <= next_walk.list[first_set].row;
      rows_left_q <= LIST_LEN_W'((12'(next_walk.list[first_set].count) + 12'd1) >> 1);
      odd_q       <= next_walk.list[first_set].count[0];
    end else if (list_done && !finish) begin
      set_q       <= 1'b1;
      row_q       <= walk_q.list[1].row;
      rows_left_q <= LIST_LEN_W'((12'(walk_q.list[1].count) + 12'd1) >> 1);
      odd_q       <= walk_q.list[1].count[0];
    end else if (step) begin
      row_q       <= row_q + 1'b1;
      rows_left_q <= rows_left_q - 1'b1;
    end
  end

  // Track rows in flight for the credit check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[IN_FLIGHT-2:0], step};
    end
  end

  // Classify the host command
  assign host_set = host_req.table_sel == TBL_LIST1;
  assign host_error = !(host_req.table_sel == TBL_LIST0 || (SHADOW_EN && host_set)) ||
      !(host_req.op == HOST_READ || host_req.op == HOST_WRITE) ||
      host_req.addr >= HOST_ADDR_W'(LIST_ROWS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (host_grant || !host.req_valid) begin
      host_wait_q <= '0;
    end else if (host_wait_q != '1) begin
      host_wait_q <= host_wait_q + 1'b1;
    end
  end

  assign host.req_ready = host_grant;

  // Drive the list memories
  always_comb begin
    ram_addr = row_q;
    ram_en   = '0;
    ram_we   = '0;
    if (host_grant) begin
      ram_addr = host_req.addr[LIST_ROW_W-1:0];
      if (!host_error) begin
        ram_en[SETS>1?host_set : 1'b0] = 1'b1;
        ram_we[SETS>1?host_set : 1'b0] = host_req.op == HOST_WRITE;
      end
    end else if (step) begin
      ram_en[SETS>1?set_q : 1'b0] = 1'b1;
    end
  end

  for (genvar set = 0; set < SETS; set++) begin : g_set
    sng_ram_1rw #(
        .DEPTH(LIST_ROWS),
        .WIDTH(ROW_BITS)
    ) u_list (
        .clk    (clk),
        .en     (ram_en[set]),
        .we     (ram_we[set]),
        .addr   (ram_addr),
        .wr_data(host_req.wdata[ROW_BITS-1:0]),
        .rd_data(ram_rd_data[set])
    );
  end

  // Answer the host two cycles after its command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_done_q    <= 1'b0;
      host.rsp_valid <= 1'b0;
    end else begin
      host_done_q    <= host_grant;
      host.rsp_valid <= host_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_grant) begin
      host_read_q  <= host_req.op == HOST_READ;
      host_set_q   <= SETS > 1 && host_set;
      host_error_q <= host_error;
    end
    if (host_done_q) begin
      host.rsp.error <= host_error_q;
      host.rsp.ecc_error <= 1'b0;
      host.rsp.rdata <= '0;
      if (host_read_q && !host_error_q) begin
        host.rsp.rdata[ROW_BITS-1:0] <= ram_rd_data[SETS>1?host_set_q : 1'b0];
      end
    end
  end

  // Remember what each row read belongs to
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      read_walk_q    <= walk_q;
      read_set_q     <= set_q;
      read_swap_q    <= swap_q;
      read_entries_q <= {!(rows_left_q == LIST_LEN_W'(1) && odd_q), 1'b1};
    end
  end

  // Register the row next to the multipliers. The tiles of both lists spread over the die, so the tile select
  // and the set mux take a cycle of their own, and the multipliers take one cycle less to keep the latency.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      row_walk_q    <= read_walk_q;
      row_set_q     <= read_set_q;
      row_swap_q    <= read_swap_q;
      row_entries_q <= read_entries_q;
      row_data_q    <= ram_rd_data[SETS>1?read_set_q : 1'b0];
    end
  end

  // Keep the entries of baskets on this list's set during a swap
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      keep[i] = row_valid_q && row_entries_q[i] &&
          (!row_swap_q || wset.set_sel[row_data_q[i].basket] == row_set_q);
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_port
    sng_fanout_port u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (keep[port]),
        .entry     (row_data_q[port]),
        .kind      (row_walk_q.kind),
        .fresh     (row_walk_q.fresh),
        .order     (row_walk_q.order),
        .slot_first(row_walk_q.slot_first),
        .mark      (row_walk_q.mark),
        .d_bid     (row_walk_q.d_bid),
        .d_ask     (row_walk_q.d_ask),
        .etf_bid   (row_walk_q.etf_bid),
        .etf_ask   (row_walk_q.etf_ask),
        .upd_out   (upd_out[port]),
        .queued    (port_queued[port]),
        .busy      (port_busy[port])
    );
  end

  // Report epochs of queued and walking requests
  always_comb begin
    walk_busy = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (QUEUE_CNT_W'(i) < queue_count_q) begin
        walk_busy[queue_q[QUEUE_PTR_W'(queue_rd_q+QUEUE_PTR_W'(i))].order.epoch] = 1'b1;
      end
    end
    if (active_q) begin
      walk_busy[walk_q.order.epoch] = 1'b1;
    end
    if (read_valid_q) begin
      walk_busy[read_walk_q.order.epoch] = 1'b1;
    end
    if (row_valid_q) begin
      walk_busy[row_walk_q.order.epoch] = 1'b1;
    end
  end

  assign drain.busy          = walk_busy | port_busy[0] | port_busy[1];
  assign drain.inhibit_valid = 1'b0;
  assign drain.inhibit_epoch = ctl.epoch;
  assign drain.sweep_done    = 1'b1;
  assign drain.sweep_token   = ctl.sweep_token;

  // ECC reports (not built yet)
  assign ecc.report = '0;

endmodule
