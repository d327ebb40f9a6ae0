// Crossbar shared side-buffer pool

module sng_xbar_pool #(
    parameter int unsigned INPUTS = 8,
    parameter int unsigned BANKS = 8,
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64,
    parameter int unsigned DATA_W = 8,
    localparam int unsigned ENTRIES = SHARED + INPUTS,
    localparam int unsigned IDX_W = $clog2(ENTRIES),
    localparam int unsigned FREE_W = $clog2(ENTRIES + 1),
    localparam int unsigned SHARED_W = $clog2(SHARED + 1),
    localparam int unsigned CNT_W = $clog2(CAP + 1),
    localparam int unsigned IN_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Arrivals
    input  logic [INPUTS-1:0]             in_valid,
    output logic [INPUTS-1:0]             in_ready,
    input  logic [INPUTS-1:0][BANK_W-1:0] in_bank,
    input  logic [INPUTS-1:0][DATA_W-1:0] in_data,

    // Queues seen by the scheduler, and its matching
    output logic [INPUTS-1:0][BANKS-1:0] voq_nonempty,
    input  logic [INPUTS-1:0][BANKS-1:0] grant,

    // Transfers, one cycle after the grant
    output logic [BANKS-1:0]             xfer_valid,
    output logic [BANKS-1:0][DATA_W-1:0] xfer_data
);

  // Spare entry per input and accounting. The entries an input holds count
  // its spare, so the spare of an idle input is its reserved entry, and the
  // cap includes it.
  logic [  INPUTS-1:0]                        spare_valid_q;
  logic [  INPUTS-1:0][ IDX_W-1:0]            spare_q;
  logic [  INPUTS-1:0][ CNT_W-1:0]            held_q;
  logic [SHARED_W-1:0]                        shared_used_q;
  logic [    IN_W-1:0]                        rotate_q;

  // Free list
  logic [ ENTRIES-1:0][ IDX_W-1:0]            free_q;
  logic [   IDX_W-1:0]                        free_rd_q;
  logic [   IDX_W-1:0]                        free_wr_q;
  logic [  FREE_W-1:0]                        free_count_q;

  // Queues, links and payload
  logic [  INPUTS-1:0][ BANKS-1:0][IDX_W-1:0] head_q;
  logic [  INPUTS-1:0][ BANKS-1:0][IDX_W-1:0] tail_q;
  logic [  INPUTS-1:0][ BANKS-1:0][CNT_W-1:0] count_q;
  logic [ ENTRIES-1:0][ IDX_W-1:0]            next_q;
  logic [ ENTRIES-1:0][DATA_W-1:0]            data_q;

  // Transfer stage
  logic [   BANKS-1:0]                        xfer_valid_q;
  logic [   BANKS-1:0][  IN_W-1:0]            xfer_input_q;
  logic [   BANKS-1:0][ IDX_W-1:0]            xfer_index_q;

  logic [  INPUTS-1:0]                        take;
  logic [  INPUTS-1:0][BANK_W-1:0]            dequeue_bank;
  logic [  INPUTS-1:0][ IDX_W-1:0]            dequeue_head;
  logic [  INPUTS-1:0][ IDX_W-1:0]            dequeue_next;
  logic [   BANKS-1:0]                        bank_granted;
  logic [   BANKS-1:0][  IN_W-1:0]            bank_input;
  logic [  INPUTS-1:0]                        freed;
  logic [  INPUTS-1:0][ IDX_W-1:0]            freed_index;
  logic [  INPUTS-1:0]                        need;
  logic [  INPUTS-1:0]                        recycle;
  logic [  INPUTS-1:0]                        release_entry;
  logic [  INPUTS-1:0]                        reserved_request;
  logic [  INPUTS-1:0]                        shared_request;
  logic [  INPUTS-1:0]                        alloc;
  logic [  INPUTS-1:0][ IDX_W-1:0]            alloc_index;
  logic [  INPUTS-1:0][ IDX_W-1:0]            push_position;
  logic [     IDX_W:0]                        alloc_total;
  logic [     IDX_W:0]                        release_total;
  logic [  SHARED_W:0]                        shared_room;
  logic [  SHARED_W:0]                        shared_taken;
  logic [  SHARED_W:0]                        shared_given;

  // Guard reads of the pool arrays, whose size need not be a power of two
  function automatic logic stored(input logic [IDX_W-1:0] index);
    return (IDX_W + 1)'(index) < (IDX_W + 1)'(ENTRIES);
  endfunction

  function automatic logic [IDX_W-1:0] wrap(input logic [IDX_W:0] position);
    return (position >= (IDX_W + 1)'(ENTRIES)) ? IDX_W'(position - (IDX_W + 1)'(ENTRIES)) : IDX_W'(position);
  endfunction

  // Accept into the spare entry, so ready never waits on valid
  assign take = in_valid & spare_valid_q;
  assign in_ready = spare_valid_q;

  // Decode the matching per input and per bank
  always_comb begin
    dequeue_bank = '0;
    bank_granted = '0;
    bank_input   = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (grant[i][b]) begin
          dequeue_bank[i] |= BANK_W'(b);
          bank_granted[b] = 1'b1;
          bank_input[b] |= IN_W'(i);
        end
      end
    end
  end

  // Read the head and its successor of each dequeued queue
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      dequeue_head[i] = head_q[i][dequeue_bank[i]];
      dequeue_next[i] = stored(dequeue_head[i]) ? next_q[dequeue_head[i]] : '0;
    end
  end

  // Map entries leaving the transfer stage back to their inputs
  always_comb begin
    freed = '0;
    freed_index = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (xfer_valid_q[b] && xfer_input_q[b] == IN_W'(i)) begin
          freed[i] = 1'b1;
          freed_index[i] |= xfer_index_q[b];
        end
      end
    end
  end

  // Decide how each input's spare entry is refilled. An entry freed in the
  // same cycle is handed straight back to its input, so the free list never
  // has to supply an entry that it receives in the same cycle.
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      need[i] = !spare_valid_q[i] || in_valid[i];
      recycle[i] = need[i] && freed[i];
      release_entry[i] = !need[i] && freed[i];
      reserved_request[i] = need[i] && !freed[i] && held_q[i] == '0;
      shared_request[i] = need[i] && !freed[i] && held_q[i] != '0 && held_q[i] < CNT_W'(CAP);
    end
  end

  // Share the remaining room in rotating order
  assign shared_room = (SHARED_W + 1)'(SHARED) - (SHARED_W + 1)'(shared_used_q);

  always_comb begin
    logic [IN_W:0] ahead;
    logic [IN_W:0] rank_i;
    logic [IN_W:0] rank_j;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      ahead  = '0;
      rank_i = rank(IN_W'(i));
      for (int unsigned j = 0; j < INPUTS; j++) begin
        rank_j = rank(IN_W'(j));
        if (shared_request[j] && rank_j < rank_i) begin
          ahead = ahead + 1'b1;
        end
      end
      alloc[i] = reserved_request[i] || (shared_request[i] && (SHARED_W + 1)'(ahead) < shared_room);
    end
  end

  function automatic logic [IN_W:0] rank(input logic [IN_W-1:0] port);
    return (port >= rotate_q) ? (IN_W + 1)'(port - rotate_q) : (IN_W + 1)'(port) + (IN_W + 1)'(INPUTS) - (IN_W + 1)'(rotate_q);
  endfunction

  // Pop and push the free list in input order
  always_comb begin
    logic [IDX_W:0] pops;
    logic [IDX_W:0] pushes;
    pops   = '0;
    pushes = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      logic [IDX_W-1:0] position;
      position = wrap((IDX_W + 1)'(free_rd_q) + pops);
      alloc_index[i] = stored(position) ? free_q[position] : '0;
      push_position[i] = wrap((IDX_W + 1)'(free_wr_q) + pushes);
      pops = pops + (IDX_W + 1)'(alloc[i]);
      pushes = pushes + (IDX_W + 1)'(release_entry[i]);
    end
    alloc_total   = pops;
    release_total = pushes;
  end

  // Count entries moving between the reserved and shared parts
  always_comb begin
    shared_taken = '0;
    shared_given = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (alloc[i] && held_q[i] != '0) begin
        shared_taken = shared_taken + 1'b1;
      end
      if (release_entry[i] && held_q[i] > CNT_W'(1)) begin
        shared_given = shared_given + 1'b1;
      end
    end
  end

  // Update spares, accounting and the free list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_valid_q <= '0;
      spare_q <= '0;
      held_q <= '0;
      shared_used_q <= '0;
      rotate_q <= '0;
      free_rd_q <= '0;
      free_wr_q <= '0;
      free_count_q <= FREE_W'(ENTRIES);
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        free_q[e] <= IDX_W'(e);
      end
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        spare_valid_q[i] <= (spare_valid_q[i] && !in_valid[i]) || recycle[i] || alloc[i];
        if (recycle[i]) begin
          spare_q[i] <= freed_index[i];
        end else if (alloc[i]) begin
          spare_q[i] <= alloc_index[i];
        end
        held_q[i] <= held_q[i] + CNT_W'(alloc[i]) - CNT_W'(release_entry[i]);
        if (release_entry[i]) begin
          free_q[push_position[i]] <= freed_index[i];
        end
      end

      shared_used_q <= SHARED_W'((SHARED_W + 1)'(shared_used_q) + shared_taken - shared_given);
      rotate_q <= (rotate_q == IN_W'(INPUTS - 1)) ? '0 : rotate_q + 1'b1;
      free_rd_q <= wrap((IDX_W + 1)'(free_rd_q) + alloc_total);
      free_wr_q <= wrap((IDX_W + 1)'(free_wr_q) + release_total);
      free_count_q <= FREE_W'(free_count_q + release_total - alloc_total);
    end
  end

  // Enqueue arrivals and dequeue matched heads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      next_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          logic arrive;
          logic leave;
          arrive = take[i] && in_bank[i] == BANK_W'(b);
          leave  = grant[i][b];

          if (leave && count_q[i][b] > CNT_W'(1)) begin
            head_q[i][b] <= dequeue_next[i];
          end

          if (arrive) begin
            if (count_q[i][b] == '0 || (leave && count_q[i][b] == CNT_W'(1))) begin
              head_q[i][b] <= spare_q[i];
            end else begin
              next_q[tail_q[i][b]] <= spare_q[i];
            end
            tail_q[i][b] <= spare_q[i];
          end

          count_q[i][b] <= count_q[i][b] + CNT_W'(arrive) - CNT_W'(leave);
        end
      end
    end
  end

  // Store payloads
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      if (take[i]) begin
        data_q[spare_q[i]] <= in_data[i];
      end
    end
  end

  // Register the matched heads for the transfer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid_q <= '0;
      xfer_input_q <= '0;
      xfer_index_q <= '0;
    end else begin
      xfer_valid_q <= bank_granted;
      for (int unsigned b = 0; b < BANKS; b++) begin
        xfer_input_q[b] <= bank_input[b];
        xfer_index_q[b] <= dequeue_head[bank_input[b]];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        voq_nonempty[i][b] = count_q[i][b] != '0;
      end
    end
  end

  assign xfer_valid = xfer_valid_q;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      xfer_data[b] = stored(xfer_index_q[b]) ? data_q[xfer_index_q[b]] : '0;
    end
  end

endmodule
