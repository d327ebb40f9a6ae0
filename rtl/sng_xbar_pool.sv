// Crossbar side buffers

module sng_xbar_pool #(
    parameter int unsigned INPUTS = 8,
    parameter int unsigned BANKS = 8,
    parameter int unsigned SHARED = 160,
    parameter int unsigned CAP = 64,
    parameter int unsigned DATA_W = 8,

    // An input holds at most CAP entries, its spare included, and at most the
    // shared entries plus its reserved one, so its memory has no more slots.
    localparam int unsigned SLOTS = (CAP < SHARED + 1) ? CAP : SHARED + 1,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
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
  logic [  INPUTS-1:0]                         spare_valid_q;
  logic [  INPUTS-1:0][SLOT_W-1:0]             spare_q;
  logic [  INPUTS-1:0][ CNT_W-1:0]             held_q;
  logic [SHARED_W-1:0]                         shared_used_q;
  logic [    IN_W-1:0]                         rotate_q;

  // Free slots of each input's memory
  logic [  INPUTS-1:0][ SLOTS-1:0]             free_q;

  // Queue heads, tails and lengths
  logic [  INPUTS-1:0][ BANKS-1:0][SLOT_W-1:0] head_q;
  logic [  INPUTS-1:0][ BANKS-1:0][SLOT_W-1:0] tail_q;
  logic [  INPUTS-1:0][ BANKS-1:0][ CNT_W-1:0] count_q;

  // Transfer stage
  logic [   BANKS-1:0]                         xfer_valid_q;
  logic [   BANKS-1:0][  IN_W-1:0]             xfer_input_q;
  logic [  INPUTS-1:0]                         read_valid_q;
  logic [  INPUTS-1:0][SLOT_W-1:0]             read_slot_q;

  logic [  INPUTS-1:0]                         take;
  logic [  INPUTS-1:0]                         granted;
  logic [  INPUTS-1:0][SLOT_W-1:0]             dequeue_head;
  logic [  INPUTS-1:0][SLOT_W-1:0]             dequeue_next;
  logic [  INPUTS-1:0]                         link;
  logic [  INPUTS-1:0][SLOT_W-1:0]             link_slot;
  logic [   BANKS-1:0]                         bank_granted;
  logic [   BANKS-1:0][  IN_W-1:0]             bank_input;
  logic [  INPUTS-1:0][DATA_W-1:0]             payload;
  logic [  INPUTS-1:0]                         need;
  logic [  INPUTS-1:0]                         recycle;
  logic [  INPUTS-1:0]                         release_entry;
  logic [  INPUTS-1:0]                         reserved_request;
  logic [  INPUTS-1:0]                         shared_request;
  logic [  INPUTS-1:0]                         alloc;
  logic [  INPUTS-1:0][SLOT_W-1:0]             alloc_slot;
  logic [  SHARED_W:0]                         shared_room;
  logic [  SHARED_W:0]                         shared_taken;
  logic [  SHARED_W:0]                         shared_given;

  // Accept into the spare entry, so ready never waits on valid
  assign take = in_valid & spare_valid_q;
  assign in_ready = spare_valid_q;

  // Select the granted queue of each input and the input of each bank
  always_comb begin
    bank_granted = '0;
    bank_input   = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      granted[i] = |grant[i];
      dequeue_head[i] = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (grant[i][b]) begin
          dequeue_head[i] |= head_q[i][b];
          bank_granted[b] = 1'b1;
          bank_input[b] |= IN_W'(i);
        end
      end
    end
  end

  // Find the tail to link an arrival behind, unless its queue is empty or
  // loses its last entry in the same cycle
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      link[i] = 1'b0;
      link_slot[i] = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (in_bank[i] == BANK_W'(b)) begin
          link[i] = take[i] && count_q[i][b] != '0 && !(grant[i][b] && count_q[i][b] == CNT_W'(1));
          link_slot[i] = tail_q[i][b];
        end
      end
    end
  end

  // Pick the lowest free slot of each input
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      alloc_slot[i] = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (free_q[i][s]) begin
          alloc_slot[i] = SLOT_W'(s);
        end
      end
    end
  end

  // Take and return slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (alloc[i]) begin
          free_q[i][alloc_slot[i]] <= 1'b0;
        end
        if (release_entry[i]) begin
          free_q[i][read_slot_q[i]] <= 1'b1;
        end
      end
    end
  end

  // Per-input links and memory
  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    logic [SLOTS-1:0][SLOT_W-1:0] next_q;

    // Read the successor of the dequeued head
    assign dequeue_next[i] = ((SLOT_W + 1)'(dequeue_head[i]) < (SLOT_W + 1)'(SLOTS)) ? next_q[dequeue_head[i]] : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_q <= '0;
      end else if (link[i]) begin
        next_q[link_slot[i]] <= spare_q[i];
      end
    end

    // Read the head at grant time, so its payload meets the transfer stage.
    // The slot written in the same cycle is the spare, never a queued head.
    sng_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH(DATA_W)
    ) u_payload (
        .clk    (clk),
        .rd_en  (granted[i]),
        .rd_addr(dequeue_head[i]),
        .rd_data(payload[i]),
        .wr_en  (take[i]),
        .wr_addr(spare_q[i]),
        .wr_data(in_data[i])
    );
  end

  // Decide how each input's spare entry is refilled. An entry freed in the
  // same cycle is handed straight back to its input, so the free map never
  // has to supply a slot that it receives in the same cycle.
  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      need[i] = !spare_valid_q[i] || in_valid[i];
      recycle[i] = need[i] && read_valid_q[i];
      release_entry[i] = !need[i] && read_valid_q[i];
      reserved_request[i] = need[i] && !read_valid_q[i] && held_q[i] == '0;
      shared_request[i] = need[i] && !read_valid_q[i] && held_q[i] != '0 && held_q[i] < CNT_W'(CAP);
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

  // Update spares and accounting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_valid_q <= '0;
      spare_q <= '0;
      held_q <= '0;
      shared_used_q <= '0;
      rotate_q <= '0;
    end else begin
      for (int unsigned i = 0; i < INPUTS; i++) begin
        spare_valid_q[i] <= (spare_valid_q[i] && !in_valid[i]) || recycle[i] || alloc[i];
        if (recycle[i]) begin
          spare_q[i] <= read_slot_q[i];
        end else if (alloc[i]) begin
          spare_q[i] <= alloc_slot[i];
        end
        held_q[i] <= held_q[i] + CNT_W'(alloc[i]) - CNT_W'(release_entry[i]);
      end

      shared_used_q <= SHARED_W'((SHARED_W + 1)'(shared_used_q) + shared_taken - shared_given);
      rotate_q <= (rotate_q == IN_W'(INPUTS - 1)) ? '0 : rotate_q + 1'b1;
    end
  end

  // Enqueue arrivals and dequeue matched heads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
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
            end
            tail_q[i][b] <= spare_q[i];
          end

          count_q[i][b] <= count_q[i][b] + CNT_W'(arrive) - CNT_W'(leave);
        end
      end
    end
  end

  // Register the matching and the slots read for the transfer. A slot is
  // freed in the transfer cycle, after its payload has been read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_valid_q <= '0;
      xfer_input_q <= '0;
      read_valid_q <= '0;
      read_slot_q  <= '0;
    end else begin
      xfer_valid_q <= bank_granted;
      xfer_input_q <= bank_input;
      read_valid_q <= granted;
      read_slot_q  <= dequeue_head;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        voq_nonempty[i][b] = count_q[i][b] != '0;
      end
    end
  end

  // Steer each input's read word to the bank it was granted
  assign xfer_valid = xfer_valid_q;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      xfer_data[b] = '0;
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (xfer_input_q[b] == IN_W'(i)) begin
          xfer_data[b] = payload[i];
        end
      end
    end
  end

endmodule
