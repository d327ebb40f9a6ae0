// Symbol lookup

module sng_symbol_lookup
  import sng_pkg::*;
  import sng_symbol_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  cfg_t                                  cfg,
           sng_stream_if.dst                      rec_in,
           sng_stream_if.src                      rec_out,
           sng_host_if.unit                       host,
           sng_drain_if.unit                      drain,
           sng_ecc_if.unit                        ecc,
    output logic             [EV_SLICE_COUNT-1:0] events,
    output logic                                  init_done
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = 3;
  localparam int unsigned SLOT_PLACES = SYM_WAYS * SYM_SLOTS;
  localparam int unsigned FORCE_WAIT = 64;
  localparam int unsigned WAIT_W = 7;

  // Lookup pipeline
  logic                                         accept;
  logic                                         look_valid_q;
  rec_body_t                                    look_body_q;
  logic        [     VENUES-1:0]                look_venue_q;
  logic        [GAP_EPOCH_W-1:0]                look_gap_q;
  order_t                                       look_order_q;
  sym_bucket_t [   SYM_WAYS-1:0]                look_bucket;
  logic        [SLOT_PLACES-1:0]                look_match;
  logic                                         look_hit;
  logic        [      LEG_W-1:0]                look_leg;
  leg_rec_t                                     look_out;

  // Output queue
  logic        [  OUT_CNT_W-1:0]                out_count;
  // Records are admitted by the queue's count, so its full flag is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     EPOCHS-1:0][OUT_CNT_W-1:0] out_held_q;
  logic                                         push;
  logic                                         pop;

  // Table port of the update engine
  logic        [   SYM_WAYS-1:0]                table_rd_req;
  logic        [   SYM_WAYS-1:0][ BUCKET_W-1:0] table_rd_addr;
  logic                                         table_grant;
  logic        [     WAIT_W-1:0]                table_wait_q;
  logic                                         table_force;
  logic                                         lookup_room;
  logic        [   SYM_WAYS-1:0]                read_en;
  logic        [   SYM_WAYS-1:0][ BUCKET_W-1:0] read_addr;
  logic        [   SYM_WAYS-1:0]                table_we;
  logic        [   SYM_WAYS-1:0][ BUCKET_W-1:0] table_addr;
  sym_bucket_t [   SYM_WAYS-1:0]                table_wdata;
  logic                                         insert_fail;
  logic                                         miss_q;

  sng_symbol_update u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .host         (host),
      .table_rd_req (table_rd_req),
      .table_rd_addr(table_rd_addr),
      .table_grant  (table_grant),
      .table_rdata  (look_bucket),
      .table_we     (table_we),
      .table_addr   (table_addr),
      .table_wdata  (table_wdata),
      .insert_fail  (insert_fail),
      .init_done    (init_done)
  );

  // Share the read port, lookups first
  assign lookup_room = init_done && ((out_count + OUT_CNT_W'(look_valid_q)) < OUT_CNT_W'(OUT_DEPTH));
  assign table_force = (table_wait_q == WAIT_W'(FORCE_WAIT));
  assign rec_in.ready = lookup_room && !table_force;
  assign accept = rec_in.valid && rec_in.ready;
  assign table_grant = (|table_rd_req) && !accept;

  // Count the cycles an engine read has waited. After 64 the input closes for one cycle to let the read through,
  // so a table command makes progress under a lookup every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_wait_q <= '0;
    end else if (table_grant || !(|table_rd_req)) begin
      table_wait_q <= '0;
    end else begin
      table_wait_q <= table_wait_q + 1'b1;
    end
  end

  // Steer each way's read port
  always_comb begin
    read_en   = accept ? '1 : (table_grant ? table_rd_req : '0);
    read_addr = table_rd_addr;
    if (accept) begin
      read_addr[0] = rec_in.data.bucket0;
      read_addr[1] = rec_in.data.bucket1;
    end
  end

  for (genvar way = 0; way < SYM_WAYS; way++) begin : g_way
    sng_ram_1r1w #(
        .DEPTH(CUCKOO_BUCKETS),
        .WIDTH(SYM_BUCKET_BITS)
    ) u_ram (
        .clk    (clk),
        .rd_en  (read_en[way]),
        .rd_addr(read_addr[way]),
        .rd_data(look_bucket[way]),
        .wr_en  (table_we[way]),
        .wr_addr(table_addr[way]),
        .wr_data(table_wdata[way])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      look_body_q  <= rec_in.data.body;
      look_venue_q <= rec_in.data.venue_onehot;
      look_gap_q   <= rec_in.data.gap_epoch;
      look_order_q <= rec_in.data.order;
    end
  end

  // Compare the four candidate slots. A moved entry can sit in two places for a while, both with one leg.
  always_comb begin
    look_leg = '0;
    for (int unsigned place = 0; place < SLOT_PLACES; place++) begin
      look_match[place] = look_bucket[place/SYM_SLOTS][place%SYM_SLOTS].valid
                          && (look_bucket[place/SYM_SLOTS][place%SYM_SLOTS].id == look_body_q.id);
    end
    for (int unsigned rank = 0; rank < SLOT_PLACES; rank++) begin
      if (look_match[SLOT_PLACES-1-rank]) begin
        look_leg = look_bucket[(SLOT_PLACES-1-rank)/SYM_SLOTS][(SLOT_PLACES-1-rank)%SYM_SLOTS].leg;
      end
    end
    look_hit = |look_match;
  end

  assign look_out = '{
          body: look_body_q,
          venue_onehot: look_venue_q,
          gap_epoch: look_gap_q,
          order: look_order_q,
          leg: look_leg,
          lost: 1'b0
      };

  assign push = look_valid_q && look_hit;
  assign pop = rec_out.valid && rec_out.ready;

  // Queue the hits
  sng_fifo #(
      .WIDTH     ($bits(leg_rec_t)),
      .DEPTH     (OUT_DEPTH),
      .RAM_BACKED(1'b0)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(look_out),
      .full     (out_full),
      .out_valid(rec_out.valid),
      .out_data (rec_out.data),
      .out_ready(rec_out.ready),
      .count    (out_count)
  );

  // Count queued records by epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_held_q <= '0;
    end else begin
      for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
        out_held_q[epoch] <= out_held_q[epoch]
                           + OUT_CNT_W'(push && (look_order_q.epoch == EPOCH_W'(epoch)))
                           - OUT_CNT_W'(pop && (rec_out.data.order.epoch == EPOCH_W'(epoch)));
      end
    end
  end

  // Report held records by epoch
  always_comb begin
    for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
      drain.busy[epoch] = (out_held_q[epoch] != '0) || (look_valid_q && (look_order_q.epoch == EPOCH_W'(epoch)));
    end
  end

  assign drain.inhibit_valid = 1'b0;
  assign drain.inhibit_epoch = '0;
  assign drain.sweep_done = 1'b0;
  assign drain.sweep_token = '0;

  // Count misses and failed inserts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= look_valid_q && !look_hit;
    end
  end

  always_comb begin
    events = '0;
    events[EV_SLICE_LOOKUP_MISS] = miss_q;
    events[EV_SLICE_INSERT_FAIL] = insert_fail;
  end

  // ECC reports (not built yet)
  assign ecc.report = '0;

endmodule
