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
  localparam int unsigned ROW_BITS = 2 * LIST_CODE_W;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PORT_DEPTH = 8;
  localparam int unsigned STARVE_W = 4;
  localparam int unsigned PATROL_WAIT_W = $clog2(PATROL_WAIT + 1);

  typedef logic [1:0][LIST_CODE_W-1:0] code_row_t;

  walk_t                                       queue_q          [QUEUE_DEPTH];
  logic        [QUEUE_PTR_W-1:0]               queue_rd_q;
  logic        [QUEUE_PTR_W-1:0]               queue_wr_q;
  logic        [QUEUE_CNT_W-1:0]               queue_count_q;
  logic                                        queue_push;
  logic                                        queue_pop;
  walk_t                                       next_walk;
  logic                                        next_valid;
  logic                                        take;

  // Init sweep
  logic                                        init_q;
  logic        [ LIST_ROW_W-1:0]               sweep_row_q;

  // Walker
  logic                                        active_q;
  walk_t                                       walk_q;
  logic                                        set_q;
  logic                                        swap_q;
  logic        [ LIST_ROW_W-1:0]               row_q;
  logic        [ LIST_LEN_W-1:0]               rows_left_q;
  logic                                        odd_q;
  logic                                        walking;
  walk_t                                       cur_walk;
  logic                                        cur_swap;
  logic                                        cur_set;
  logic        [ LIST_ROW_W-1:0]               cur_row;
  logic        [ LIST_LEN_W-1:0]               cur_left;
  logic                                        cur_odd;
  logic                                        walk_wants;
  logic                                        step;
  logic                                        list_done;
  logic                                        finish;
  logic                                        first_set;
  logic        [            1:0]               issue_q;
  logic        [            2:0]               flight_count;
  logic        [            2:0]               room_count;
  logic        [            1:0][         3:0] port_queued;
  logic                                        credit_ok;
  logic                                        room_ok;

  // List port, chosen a cycle ahead of its access
  logic        [       SETS-1:0]               ram_en;
  logic        [       SETS-1:0]               ram_we;
  logic        [ LIST_ROW_W-1:0]               ram_addr;
  code_row_t                                   ram_wr_data;
  logic        [       SETS-1:0]               ram_en_q;
  logic        [       SETS-1:0]               ram_we_q;
  logic        [ LIST_ROW_W-1:0]               ram_addr_q;
  code_row_t                                   ram_wr_data_q;
  logic        [       SETS-1:0][ROW_BITS-1:0] ram_rd_data;
  logic                                        op_set_q;

  // Row read
  logic                                        acc_valid_q;
  walk_t                                       acc_walk_q;
  logic                                        acc_set_q;
  logic                                        acc_swap_q;
  logic        [            1:0]               acc_entries_q;
  logic        [ LIST_ROW_W-1:0]               acc_row_q;
  logic                                        read_valid_q;
  walk_t                                       read_walk_q;
  logic                                        read_set_q;
  logic                                        read_swap_q;
  logic        [            1:0]               read_entries_q;
  logic        [ LIST_ROW_W-1:0]               read_row_q;
  code_row_t                                   read_data;

  // Registered row, and the row behind it while a corrected row is sent
  logic                                        row_valid_q;
  logic                                        row_fixed_q;
  walk_t                                       row_walk_q;
  logic                                        row_set_q;
  logic                                        row_swap_q;
  logic        [            1:0]               row_entries_q;
  logic        [ LIST_ROW_W-1:0]               row_addr_q;
  code_row_t                                   row_data_q;
  code_row_t                                   row_check_q;
  logic        [            1:0]               row_lost_q;
  list_entry_t [            1:0]               row_entry;
  logic        [            1:0][LIST_ENTRY_W-1:0] row_data;
  code_row_t                                   row_fixed;
  logic        [            1:0]               row_corrected;
  logic        [            1:0]               row_bad;
  logic        [            1:0]               row_report;
  logic                                        row_error;
  logic                                        row_issue;
  logic        [            1:0]               keep;
  logic                                        wait_valid_q;
  walk_t                                       wait_walk_q;
  logic                                        wait_set_q;
  logic                                        wait_swap_q;
  logic        [            1:0]               wait_entries_q;
  logic        [ LIST_ROW_W-1:0]               wait_addr_q;
  code_row_t                                   wait_data_q;

  // Host window
  host_req_t                                   host_req;
  logic                                        host_set;
  logic                                        host_error;
  logic                                        host_seen_q;
  logic                                        host_turn;
  logic                                        host_grant;
  logic                                        host_write;
  logic                                        host_grant_q;
  logic        [   STARVE_W-1:0]               host_wait_q;
  code_row_t                                   host_code;
  code_row_t                                   host_code_q;
  logic        [   ROW_BITS-1:0]               host_flip;
  logic        [            1:0]               host_done_q;
  logic                                        host_read_q;
  logic                                        host_error_q;

  // Host and patrol reads
  logic                                        side_read;
  logic                                        side_op_q;
  logic                                        side_valid_q;
  logic                                        side_host_q;
  logic                                        side_set_q;
  logic        [ LIST_ROW_W-1:0]               side_row_q;
  logic                                        side_check_q;
  logic                                        side_check_host_q;
  logic                                        side_check_set_q;
  logic        [ LIST_ROW_W-1:0]               side_check_row_q;
  code_row_t                                   side_code_q;
  code_row_t                                   side_fixed;
  logic        [            1:0][LIST_ENTRY_W-1:0] side_data;
  logic        [            1:0]               side_corrected;
  logic        [            1:0]               side_bad;

  // Patrol
  logic        [           15:0]               patrol_timer_q;
  logic                                        patrol_due_q;
  logic        [ LIST_ROW_W-1:0]               patrol_row_q;
  logic                                        patrol_set_q;
  logic        [ LIST_ROW_W-1:0]               patrol_op_row_q;
  logic                                        patrol_op_set_q;
  logic                                        patrol_read_q;
  logic                                        patrol_open_q;
  logic                                        patrol_write_q;
  logic                                        patrol_stale_q;
  logic        [PATROL_WAIT_W-1:0]             patrol_wait_q;
  code_row_t                                   patrol_fix_q;
  logic                                        patrol_start;
  logic                                        patrol_pending;
  logic                                        patrol_force;
  logic                                        patrol_grant;
  logic                                        patrol_hit;
  logic                                        patrol_hit_q;
  logic                                        patrol_checked;
  logic                                        patrol_repair;

  logic                                        inhibit_q;
  ecc_report_t [ECC_REPORTS-1:0]               report_q;
  logic        [            1:0][  EPOCHS-1:0] port_busy;
  logic        [     EPOCHS-1:0]               walk_busy;
  logic                                        unused;

  assign init_done = init_q;
  assign host_req  = host.req;
  assign unused    = ^{read_walk_q.leg, read_walk_q.list, row_walk_q.leg, row_walk_q.list, acc_walk_q.leg,
      acc_walk_q.list, host_req.wdata, cfg, row_data};

  // Write the all-zero code word to every row of both sets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q      <= 1'b0;
      sweep_row_q <= '0;
    end else if (!init_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == LIST_ROW_W'(LIST_ROWS - 1)) begin
        init_q <= 1'b1;
      end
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

  // Decide each list port cycle one cycle ahead, so the tiles see registers only. An idle walker decides the first
  // row of a new walk in the cycle it takes the walk, which keeps a walk's first read where it was.
  assign walking  = active_q || (init_q && next_valid);
  assign cur_walk = active_q ? walk_q : next_walk;
  assign cur_swap = active_q ? swap_q : SHADOW_EN && wset.swap_active;
  assign cur_set  = active_q ? set_q : first_set;
  assign cur_row  = active_q ? row_q : next_walk.list[first_set].row;
  assign cur_left = active_q ? rows_left_q : LIST_LEN_W'((12'(next_walk.list[first_set].count) + 12'd1) >> 1);
  assign cur_odd  = active_q ? odd_q : next_walk.list[first_set].count[0];

  // Issue a row when both output queues can hold everything in flight, so the multipliers never stall
  assign flight_count = 3'(acc_valid_q) + 3'(read_valid_q) + 3'(row_valid_q) + 3'(wait_valid_q) + 3'(issue_q[0]) +
      3'(issue_q[1]);
  assign credit_ok = 32'(port_queued[0]) + 32'(flight_count) < PORT_DEPTH &&
      32'(port_queued[1]) + 32'(flight_count) < PORT_DEPTH;

  // A row decided now is read in the next cycle and then lands in the registered row or the row behind it. A row
  // with an error holds the registered row for a second cycle, so a row is decided only while at most two rows stay
  // in flight after this cycle's issue.
  assign room_count = 3'(acc_valid_q) + 3'(read_valid_q) + 3'(row_valid_q) + 3'(wait_valid_q) - 3'(row_issue);
  assign room_ok = room_count <= 3'd2;

  assign walk_wants = walking && cur_left != '0 && credit_ok && room_ok;

  // Give the host one cycle after 15 cycles of waiting
  assign host_turn = host.req_valid && host_seen_q && init_q && !patrol_force &&
      (host_wait_q == '1 || !walk_wants);

  assign step = walk_wants && !host_turn && !patrol_force;
  assign host_grant = host_turn;
  assign list_done = walking && (cur_left == '0 || (step && cur_left == LIST_LEN_W'(1)));
  assign finish = list_done && !(cur_swap && !cur_set);

  // Walk the current set, or list 0 then list 1 during a swap
  assign first_set = SHADOW_EN && !wset.swap_active && wset.set_sel[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= (active_q && !finish) || (take && (active_q || !finish));
    end
  end

  // Load a walk behind a finishing one, move to list 1, or advance the walk decided now
  always_ff @(posedge clk) begin
    if (take && active_q) begin
      walk_q      <= next_walk;
      swap_q      <= SHADOW_EN && wset.swap_active;
      set_q       <= first_set;
      row_q       <= next_walk.list[first_set].row;
      rows_left_q <= LIST_LEN_W'((12'(next_walk.list[first_set].count) + 12'd1) >> 1);
      odd_q       <= next_walk.list[first_set].count[0];
    end else if (list_done && !finish) begin
      walk_q      <= cur_walk;
      swap_q      <= cur_swap;
      set_q       <= 1'b1;
      row_q       <= cur_walk.list[1].row;
      rows_left_q <= LIST_LEN_W'((12'(cur_walk.list[1].count) + 12'd1) >> 1);
      odd_q       <= cur_walk.list[1].count[0];
    end else if (walking) begin
      walk_q      <= cur_walk;
      swap_q      <= cur_swap;
      set_q       <= cur_set;
      row_q       <= cur_row + LIST_ROW_W'(step);
      rows_left_q <= cur_left - LIST_LEN_W'(step);
      odd_q       <= cur_odd;
    end
  end

  // Classify the host command
  assign host_set = host_req.table_sel == TBL_LIST1;
  assign host_error = !(host_req.table_sel == TBL_LIST0 || (SHADOW_EN && host_set)) ||
      !(host_req.op == HOST_READ || host_req.op == HOST_WRITE) ||
      host_req.addr >= HOST_ADDR_W'(LIST_ROWS);
  assign host_write = host_grant && !host_error && host_req.op == HOST_WRITE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
      host_seen_q <= 1'b0;
    end else begin
      host_seen_q <= host.req_valid && !host_grant && !host_grant_q;
      if (host_grant || host_grant_q || !host.req_valid) begin
        host_wait_q <= '0;
      end else if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
    end
  end

  // Take the command in the cycle of its access
  assign host.req_ready = host_grant_q;

  // Encode a host row a cycle ahead of its write, flipping the bits that ECC_INJECT armed
  for (genvar entry = 0; entry < 2; entry++) begin : g_host_enc
    sng_secded_enc #(
        .DATA_W(LIST_ENTRY_W)
    ) u_enc (
        .data(host_req.wdata[entry*LIST_ENTRY_W+:LIST_ENTRY_W]),
        .code(host_code[entry])
    );
  end

  assign host_flip = ecc_flip_mask(host_req.flip)[ROW_BITS-1:0];

  always_ff @(posedge clk) begin
    host_code_q <= host_code ^ host_flip;
  end

  // Choose the next cycle of the list port
  always_comb begin
    ram_addr    = cur_row;
    ram_en      = '0;
    ram_we      = '0;
    ram_wr_data = host_code_q;
    if (!init_q) begin
      ram_addr    = sweep_row_q;
      ram_en      = '1;
      ram_we      = '1;
      ram_wr_data = '0;
    end else if (patrol_grant) begin
      ram_addr    = patrol_op_row_q;
      ram_wr_data = patrol_fix_q;
      ram_en[SETS>1?patrol_op_set_q : 1'b0] = 1'b1;
      ram_we[SETS>1?patrol_op_set_q : 1'b0] = patrol_write_q;
    end else if (host_grant) begin
      ram_addr = host_req.addr[LIST_ROW_W-1:0];
      if (!host_error) begin
        ram_en[SETS>1?host_set : 1'b0] = 1'b1;
        ram_we[SETS>1?host_set : 1'b0] = host_req.op == HOST_WRITE;
      end
    end else if (step) begin
      ram_en[SETS>1?cur_set : 1'b0] = 1'b1;
    end
  end

  // Register the port and the owner of its access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_en_q     <= '0;
      ram_we_q     <= '0;
      host_grant_q <= 1'b0;
      patrol_hit_q <= 1'b0;
      side_op_q    <= 1'b0;
    end else begin
      ram_en_q     <= ram_en;
      ram_we_q     <= ram_we;
      host_grant_q <= host_grant;
      patrol_hit_q <= host_write && host_req.addr[LIST_ROW_W-1:0] == patrol_op_row_q &&
          (SETS == 1 || host_set == patrol_op_set_q);
      side_op_q    <= side_read;
    end
  end

  always_ff @(posedge clk) begin
    ram_addr_q    <= ram_addr;
    ram_wr_data_q <= ram_wr_data;
    op_set_q      <= SETS > 1 && (host_grant ? host_set : patrol_op_set_q);
  end

  for (genvar set = 0; set < SETS; set++) begin : g_set
    sng_ram_1rw #(
        .DEPTH(LIST_ROWS),
        .WIDTH(ROW_BITS)
    ) u_list (
        .clk    (clk),
        .en     (ram_en_q[set]),
        .we     (ram_we_q[set]),
        .addr   (ram_addr_q),
        .wr_data(ram_wr_data_q),
        .rd_data(ram_rd_data[set])
    );
  end

  // Track host and patrol reads to their decoders
  assign side_read = (host_grant && !host_error && host_req.op == HOST_READ) || (patrol_grant && patrol_read_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid_q <= 1'b0;
      side_check_q <= 1'b0;
    end else begin
      side_valid_q <= side_op_q;
      side_check_q <= side_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (side_op_q) begin
      side_host_q <= host_grant_q;
      side_set_q  <= op_set_q;
      side_row_q  <= ram_addr_q;
    end
    if (side_valid_q) begin
      side_check_host_q <= side_host_q;
      side_check_set_q  <= side_set_q;
      side_check_row_q  <= side_row_q;
      side_code_q       <= ram_rd_data[SETS>1?side_set_q : 1'b0];
    end
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_side_dec
    sng_secded_dec #(
        .DATA_W(LIST_ENTRY_W)
    ) u_dec (
        .code         (side_code_q[entry]),
        .data         (side_data[entry]),
        .code_fixed   (side_fixed[entry]),
        .corrected    (side_corrected[entry]),
        .uncorrectable(side_bad[entry])
    );
  end

  // Answer the host three cycles after its command, once its row has been decoded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_done_q    <= '0;
      host.rsp_valid <= 1'b0;
    end else begin
      host_done_q    <= {host_done_q[0], host_grant_q};
      host.rsp_valid <= host_done_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (host_grant) begin
      host_read_q  <= host_req.op == HOST_READ;
      host_error_q <= host_error;
    end
    if (host_done_q[1]) begin
      host.rsp.error     <= host_error_q;
      host.rsp.ecc_error <= host_read_q && !host_error_q && side_bad != '0;
      host.rsp.rdata     <= '0;
      if (host_read_q && !host_error_q) begin
        host.rsp.rdata[2*LIST_ENTRY_W-1:0] <= side_data;
      end
    end
  end

  // Patrol: take a free cycle, or force one after PATROL_WAIT cycles of waiting. A write-back that a host write
  // spoils in this cycle is no longer pending.
  assign patrol_pending = patrol_read_q || (patrol_write_q && !patrol_hit);
  assign patrol_force = patrol_pending && patrol_wait_q == PATROL_WAIT_W'(PATROL_WAIT);
  assign patrol_grant = init_q && patrol_pending && (patrol_force || (!host_turn && !step));
  assign patrol_start = patrol_due_q && !patrol_read_q && !patrol_open_q;
  assign patrol_checked = side_check_q && !side_check_host_q;
  assign patrol_repair = patrol_checked && side_corrected != '0 && side_bad == '0;

  // A host write to the patrolled row spoils the write-back, whichever half it changed, in the cycle it reaches the
  // list. The row is compared when the port is chosen, so that the tile address stays off this path.
  assign patrol_hit = patrol_hit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patrol_timer_q <= '0;
      patrol_due_q   <= 1'b0;
    end else begin
      if (patrol_start) begin
        patrol_due_q <= 1'b0;
      end
      if (!init_q || cfg.patrol_interval == '0) begin
        patrol_timer_q <= '0;
        patrol_due_q   <= 1'b0;
      end else if (patrol_timer_q + 16'd1 >= cfg.patrol_interval) begin
        patrol_timer_q <= '0;
        patrol_due_q   <= 1'b1;
      end else begin
        patrol_timer_q <= patrol_timer_q + 16'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patrol_row_q   <= '0;
      patrol_set_q   <= 1'b0;
      patrol_read_q  <= 1'b0;
      patrol_open_q  <= 1'b0;
      patrol_write_q <= 1'b0;
      patrol_stale_q <= 1'b0;
      patrol_wait_q  <= '0;
    end else begin
      // Visit every row of set 0, then of set 1
      if (patrol_start) begin
        patrol_read_q <= 1'b1;
        if (patrol_row_q == LIST_ROW_W'(LIST_ROWS - 1)) begin
          patrol_row_q <= '0;
          patrol_set_q <= SHADOW_EN && !patrol_set_q;
        end else begin
          patrol_row_q <= patrol_row_q + 1'b1;
        end
      end

      if (patrol_grant && patrol_read_q) begin
        patrol_read_q  <= 1'b0;
        patrol_open_q  <= 1'b1;
        patrol_stale_q <= 1'b0;
      end else if (patrol_hit && patrol_open_q) begin
        patrol_stale_q <= 1'b1;
      end

      // Write the corrected row back unless a host write reached the row
      if (patrol_checked) begin
        patrol_write_q <= patrol_repair && !patrol_stale_q && !patrol_hit;
        patrol_open_q  <= patrol_repair && !patrol_stale_q && !patrol_hit;
      end else if (patrol_write_q && (patrol_grant || patrol_hit)) begin
        patrol_write_q <= 1'b0;
        patrol_open_q  <= 1'b0;
      end

      if (patrol_grant || !patrol_pending) begin
        patrol_wait_q <= '0;
      end else begin
        patrol_wait_q <= patrol_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (patrol_start) begin
      patrol_op_row_q <= patrol_row_q;
      patrol_op_set_q <= patrol_set_q;
    end
    if (patrol_repair) begin
      patrol_fix_q <= side_fixed;
    end
  end

  // Remember what each row read belongs to, through its access and its read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      acc_valid_q  <= step;
      read_valid_q <= acc_valid_q;
    end
  end

  // Load the access stage in every cycle, because its valid qualifies it and the walk decision arrives late
  always_ff @(posedge clk) begin
    acc_walk_q    <= cur_walk;
    acc_set_q     <= cur_set;
    acc_swap_q    <= cur_swap;
    acc_entries_q <= {!(cur_left == LIST_LEN_W'(1) && cur_odd), 1'b1};
    acc_row_q     <= cur_row;
    if (acc_valid_q) begin
      read_walk_q    <= acc_walk_q;
      read_set_q     <= acc_set_q;
      read_swap_q    <= acc_swap_q;
      read_entries_q <= acc_entries_q;
      read_row_q     <= acc_row_q;
    end
  end

  assign read_data = ram_rd_data[SETS>1?read_set_q : 1'b0];

  // Check the registered row from a copy of its own, so the multiplier inputs keep their load
  for (genvar entry = 0; entry < 2; entry++) begin : g_row_dec
    sng_secded_dec #(
        .DATA_W(LIST_ENTRY_W)
    ) u_dec (
        .code         (row_check_q[entry]),
        .data         (row_data[entry]),
        .code_fixed   (row_fixed[entry]),
        .corrected    (row_corrected[entry]),
        .uncorrectable(row_bad[entry])
    );

    assign row_entry[entry] = list_entry_t'(row_data_q[entry][LIST_ENTRY_W-1:0]);
  end

  // Send the raw row when it is clean. Otherwise hold it one cycle and send the corrected row, in which an
  // uncorrectable entry makes no update.
  assign row_report = {2{row_valid_q && !row_fixed_q}} & row_entries_q & (row_corrected | row_bad);
  assign row_error  = row_report != '0;
  assign row_issue  = row_valid_q && !row_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q  <= 1'b0;
      row_fixed_q  <= 1'b0;
      wait_valid_q <= 1'b0;
      issue_q      <= '0;
    end else begin
      row_valid_q  <= row_error || wait_valid_q || read_valid_q;
      row_fixed_q  <= row_error;
      wait_valid_q <= row_error ? (wait_valid_q || read_valid_q) : (wait_valid_q && read_valid_q);
      issue_q      <= {issue_q[0], row_issue};
    end
  end

  // Register the row next to the multipliers. The tiles of both lists spread over the die, so the tile select
  // and the set mux take a cycle of their own, and the multipliers take one cycle less to keep the latency.
  always_ff @(posedge clk) begin
    if (row_error) begin
      row_data_q  <= row_fixed;
      row_check_q <= row_fixed;
      row_lost_q  <= row_bad;
    end else if (wait_valid_q) begin
      row_walk_q    <= wait_walk_q;
      row_set_q     <= wait_set_q;
      row_swap_q    <= wait_swap_q;
      row_entries_q <= wait_entries_q;
      row_addr_q    <= wait_addr_q;
      row_data_q    <= wait_data_q;
      row_check_q   <= wait_data_q;
    end else if (read_valid_q) begin
      row_walk_q    <= read_walk_q;
      row_set_q     <= read_set_q;
      row_swap_q    <= read_swap_q;
      row_entries_q <= read_entries_q;
      row_addr_q    <= read_row_q;
      row_data_q    <= read_data;
      row_check_q   <= read_data;
    end
    if (read_valid_q && (row_error || wait_valid_q)) begin
      wait_walk_q    <= read_walk_q;
      wait_set_q     <= read_set_q;
      wait_swap_q    <= read_swap_q;
      wait_entries_q <= read_entries_q;
      wait_addr_q    <= read_row_q;
      wait_data_q    <= read_data;
    end
  end

  // Keep the entries of baskets on this list's set during a swap
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      keep[i] = row_issue && row_entries_q[i] && !(row_fixed_q && row_lost_q[i]) &&
          (!row_swap_q || wset.set_sel[row_entry[i].basket] == row_set_q);
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_port
    sng_fanout_port u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (keep[port]),
        .entry     (row_entry[port]),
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
    if (acc_valid_q) begin
      walk_busy[acc_walk_q.order.epoch] = 1'b1;
    end
    if (read_valid_q) begin
      walk_busy[read_walk_q.order.epoch] = 1'b1;
    end
    if (row_valid_q) begin
      walk_busy[row_walk_q.order.epoch] = 1'b1;
    end
    if (wait_valid_q) begin
      walk_busy[wait_walk_q.order.epoch] = 1'b1;
    end
  end

  // Raise the inhibit for a lost entry before any later entry of its walk leaves the multipliers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inhibit_q <= 1'b0;
    end else begin
      inhibit_q <= (row_report & row_bad) != '0;
    end
  end

  assign drain.busy          = walk_busy | port_busy[0] | port_busy[1];
  assign drain.inhibit_valid = inhibit_q;
  assign drain.inhibit_epoch = ctl.epoch;
  assign drain.sweep_done    = 1'b1;
  assign drain.sweep_token   = ctl.sweep_token;

  // Report walk errors in the first two places and host or patrol errors in the last two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= '0;
      for (int unsigned i = 0; i < 2; i++) begin
        if (row_report[i]) begin
          report_q[i] <= '{
              count_only: 1'b0,
              valid: 1'b1,
              uncorrectable: row_bad[i],
              mem: ECC_MEM_LIST,
              set: row_set_q,
              slice: '0,
              addr: ECC_ADDR_W'({row_addr_q, 1'(i)})
          };
        end
        if (side_check_q && (side_corrected[i] || side_bad[i])) begin
          report_q[2+i] <= '{
              count_only: 1'b0,
              valid: 1'b1,
              uncorrectable: side_bad[i],
              mem: ECC_MEM_LIST,
              set: side_check_set_q,
              slice: '0,
              addr: ECC_ADDR_W'({side_check_row_q, 1'(i)})
          };
        end
      end
    end
  end

  assign ecc.report = report_q;

endmodule
