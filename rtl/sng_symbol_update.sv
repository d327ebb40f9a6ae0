// Symbol table host updates

module sng_symbol_update
  import sng_pkg::*;
  import sng_hash_pkg::*;
  import sng_symbol_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
           sng_host_if.unit                              host,
    output logic            [SYM_WAYS-1:0]               table_rd_req,
    output logic            [SYM_WAYS-1:0][BUCKET_W-1:0] table_rd_addr,
    input  logic                                         table_grant,
    input  sym_row_t        [SYM_WAYS-1:0]               table_rdata,
    input  logic            [SYM_WAYS-1:0][SYM_SLOTS-1:0] table_dirty,
    input  sym_row_t        [SYM_WAYS-1:0]               table_fixed,
    input  logic            [SYM_WAYS-1:0][SYM_SLOTS-1:0] table_bad,
    output logic                                         table_check,
    output logic            [SYM_WAYS-1:0]               table_we,
    output logic            [SYM_WAYS-1:0][BUCKET_W-1:0] table_addr,
    output sym_row_t        [SYM_WAYS-1:0]               table_wdata,
    output logic                                         insert_fail,
    output logic                                         init_done
);

  typedef enum logic [3:0] {
    ST_INIT,
    ST_IDLE,
    ST_HOME_READ,
    ST_READ_LOC,
    ST_FIND,
    ST_WALK_READ,
    ST_WALK_CHECK,
    ST_MOVE_READ,
    ST_MOVE_WRITE,
    ST_PLACE
  } state_e;

  localparam int unsigned SLOT_PLACES = SYM_WAYS * SYM_SLOTS;
  localparam int unsigned CODE_W = SYM_SLOT_CODE_W;
  localparam int unsigned WDATA_W = $bits(sym_host_wdata_t);
  localparam int unsigned RDATA_W = $bits(sym_host_rdata_t);
  localparam logic [SYM_MOVES_W-1:0] MAX_MOVES = SYM_MOVES_W'(SYM_MAX_MOVES);

  state_e                                            state_q;
  logic            [     BUCKET_W-1:0]               sweep_q;

  host_op_e                                          op_q;
  logic                                              by_id_q;
  sym_loc_t                                          loc_q;
  logic            [         ID_W-1:0]               id_q;
  sym_entry_t                                        own_entry_q;
  sym_code_t                                         own_code_q;
  logic            [     SYM_WAYS-1:0][BUCKET_W-1:0] home_q;

  sym_loc_t        [SYM_MAX_MOVES-1:0]               path_q;
  logic            [  SYM_MOVES_W-1:0]               moves_q;
  logic            [  SYM_MOVES_W-1:0]               step_q;
  logic                                              cur_way_q;
  logic            [     BUCKET_W-1:0]               cur_bucket_q;
  sym_loc_t                                          target_q;
  sym_row_t                                          image_q;
  logic            [     SYM_WAYS-1:0]               read_ways_q;
  logic                                              use_fixed_q;

  logic                                              rsp_valid_q;
  logic                                              rsp_error_q;
  logic                                              rsp_ecc_error_q;
  sym_host_rdata_t                                   rsp_data_q;
  logic                                              fail_q;

  // Table port of the engine
  logic            [     SYM_WAYS-1:0]               ram_we;
  logic            [     SYM_WAYS-1:0][BUCKET_W-1:0] ram_addr;
  sym_row_t        [     SYM_WAYS-1:0]               ram_wdata;
  sym_row_t        [     SYM_WAYS-1:0]               ram_code;
  sym_bucket_t     [     SYM_WAYS-1:0]               ram_rdata;
  logic            [     SYM_WAYS-1:0][SYM_SLOTS-1:0] ram_bad;
  logic                                              data_state;
  logic                                              settle;
  logic                                              read_bad;

  // Request decode
  logic                                              accept;
  logic                                              req_by_id;
  sym_loc_t                                          req_loc;
  sym_host_wdata_t                                   req_data;
  logic                                              req_supported;
  sym_entry_t                                        req_entry;
  sym_code_t                                         req_code;
  logic            [       CODE_W-1:0]               req_flip;

  // Bucket decode for find and walk
  logic            [  SLOT_PLACES-1:0]               match;
  logic            [  SLOT_PLACES-1:0]               empty;
  sym_loc_t                                          match_loc;
  sym_loc_t                                          empty_loc;
  sym_bucket_t                                       walk_bucket;
  logic            [    SYM_SLOTS-1:0]               walk_empty;
  logic            [    SYM_SLOTS-1:0]               blocked;
  logic                                              preferred;
  logic                                              victim_slot;
  logic                                              dead_end;
  logic            [         ID_W-1:0]               victim_id;
  logic            [     BUCKET_W-1:0]               victim_alt;
  sym_loc_t                                          source_loc;
  sym_code_t                                         moved;

  // Table access requests
  logic            [     SYM_WAYS-1:0]               rd_req;
  logic            [     SYM_WAYS-1:0][BUCKET_W-1:0] rd_bucket;
  logic                                              wr_req;
  sym_loc_t                                          wr_loc;
  sym_code_t                                         wr_code;
  sym_row_t                                          wr_base;

  function automatic sym_loc_t place_loc(input logic [1:0] place,
                                         input logic [SYM_WAYS-1:0][BUCKET_W-1:0] buckets);
    sym_loc_t loc;
    loc.way = place[1];
    loc.slot = place[0];
    loc.bucket = buckets[place[1]];
    return loc;
  endfunction

  // Reads and writes of one place address it directly
  function automatic logic by_place(input host_op_e op);
    return (op == HOST_READ) || (op == HOST_WRITE);
  endfunction

  assign accept = host.req_valid && host.req_ready;
  assign req_by_id = host.req.addr[HOST_ADDR_W-1];
  assign req_loc = sym_loc_t'(host.req.addr[$bits(sym_loc_t)-1:0]);
  assign req_data = sym_host_wdata_t'(host.req.wdata[WDATA_W-1:0]);
  assign req_supported = (host.req.table_sel == TBL_SYMBOL) && !((host.req.op == HOST_WRITE) && req_by_id);

  // Encode the word the command stores for its own ID, with any injected flips
  always_comb begin
    unique case (host.req.op)
      HOST_INSERT: req_entry = '{valid: 1'b1, leg: req_data.leg, id: req_data.id};
      HOST_WRITE:  req_entry = sym_entry_t'(host.req.wdata[SYM_SLOT_W-1:0]);
      default:     req_entry = '0;
    endcase
    req_flip = ecc_flip_mask(host.req.flip)[CODE_W-1:0];
  end

  sng_secded_enc #(
      .DATA_W(SYM_SLOT_W)
  ) u_encode (
      .data(req_entry),
      .code(req_code)
  );

  // Take the raw words while they are clean, and the corrected words one cycle later otherwise. A place with an
  // uncorrectable error is seen only in that later cycle.
  assign data_state = (state_q == ST_READ_LOC) || (state_q == ST_FIND) || (state_q == ST_WALK_CHECK)
                      || (state_q == ST_MOVE_WRITE);
  assign settle = data_state && !use_fixed_q && (|(table_dirty & {{SYM_SLOTS{read_ways_q[1]}},
                                                                   {SYM_SLOTS{read_ways_q[0]}}}));
  assign table_check = data_state && !use_fixed_q;
  assign read_bad = |(ram_bad & {{SYM_SLOTS{read_ways_q[1]}}, {SYM_SLOTS{read_ways_q[0]}}});

  always_comb begin
    ram_code = use_fixed_q ? table_fixed : table_rdata;
    ram_bad  = use_fixed_q ? table_bad : '0;
    for (int unsigned way = 0; way < SYM_WAYS; way++) begin
      for (int unsigned slot = 0; slot < SYM_SLOTS; slot++) begin
        ram_rdata[way][slot] = sym_entry_t'(ram_code[way][slot][SYM_SLOT_W-1:0]);
      end
    end
  end

  // Match and free slots of the two home buckets
  always_comb begin
    match_loc = '0;
    empty_loc = '0;
    for (int unsigned place = 0; place < SLOT_PLACES; place++) begin
      match[place] = ram_rdata[place/SYM_SLOTS][place%SYM_SLOTS].valid
                     && (ram_rdata[place/SYM_SLOTS][place%SYM_SLOTS].id == id_q)
                     && !ram_bad[place/SYM_SLOTS][place%SYM_SLOTS];
      empty[place] = !ram_rdata[place/SYM_SLOTS][place%SYM_SLOTS].valid
                     && !ram_bad[place/SYM_SLOTS][place%SYM_SLOTS];
    end
    for (int unsigned rank = 0; rank < SLOT_PLACES; rank++) begin
      if (match[SLOT_PLACES-1-rank]) begin
        match_loc = place_loc(2'(SLOT_PLACES - 1 - rank), home_q);
      end
      if (empty[SLOT_PLACES-1-rank]) begin
        empty_loc = place_loc(2'(SLOT_PLACES - 1 - rank), home_q);
      end
    end
  end

  // Pick the next victim, never a place already on the path. A bad place cannot move, because its ID is unknown,
  // so it is passed over as a place on the path is.
  always_comb begin
    walk_bucket = ram_rdata[cur_way_q];
    for (int unsigned slot = 0; slot < SYM_SLOTS; slot++) begin
      walk_empty[slot] = !walk_bucket[slot].valid && !ram_bad[cur_way_q][slot];
      blocked[slot] = ram_bad[cur_way_q][slot];
      for (int unsigned move = 0; move < SYM_MAX_MOVES; move++) begin
        if ((SYM_MOVES_W'(move) < moves_q) && (path_q[move] == {cur_way_q, cur_bucket_q, slot[0]})) begin
          blocked[slot] = 1'b1;
        end
      end
    end
    preferred = moves_q[1];
    victim_slot = blocked[preferred] ? !preferred : preferred;
    dead_end = &blocked;
    victim_id = walk_bucket[victim_slot].id;
    victim_alt = cur_way_q ? bucket_hash(victim_id, 0) : bucket_hash(victim_id, 1);
  end

  assign source_loc = path_q[step_q[SYM_MOVES_W-2:0]];
  assign moved = ram_code[source_loc.way][source_loc.slot];

  // Steer reads and writes of the table
  always_comb begin
    rd_req = '0;
    rd_bucket = '0;
    wr_req = 1'b0;
    wr_loc = '0;
    wr_code = own_code_q;
    wr_base = '0;
    unique case (state_q)
      ST_HOME_READ: begin
        if (by_id_q || !by_place(op_q)) begin
          rd_req = '1;
          rd_bucket = home_q;
        end else begin
          rd_req[loc_q.way] = 1'b1;
          rd_bucket[loc_q.way] = loc_q.bucket;
        end
      end
      ST_READ_LOC: begin
        wr_req  = (op_q == HOST_WRITE) && !settle;
        wr_loc  = loc_q;
        wr_base = ram_code[loc_q.way];
      end
      ST_FIND: begin
        wr_base = ram_code[match_loc.way];
        wr_loc  = match_loc;
        if (op_q == HOST_DELETE) begin
          wr_req = |match && !settle;
        end else if (op_q == HOST_INSERT) begin
          wr_req = (|match || |empty) && !settle;
          if (!(|match)) begin
            wr_base = ram_code[empty_loc.way];
            wr_loc  = empty_loc;
          end
        end
      end
      ST_WALK_READ: begin
        rd_req[cur_way_q] = 1'b1;
        rd_bucket[cur_way_q] = cur_bucket_q;
      end
      ST_MOVE_READ: begin
        rd_req[source_loc.way] = 1'b1;
        rd_bucket[source_loc.way] = source_loc.bucket;
      end
      ST_MOVE_WRITE: begin
        wr_req  = !settle;
        wr_loc  = target_q;
        wr_base = image_q;
        wr_code = moved;
      end
      ST_PLACE: begin
        wr_req  = 1'b1;
        wr_loc  = target_q;
        wr_base = image_q;
      end
      default: ;
    endcase
  end

  // Drive the write port, clearing everything during the sweep
  always_comb begin
    for (int unsigned way = 0; way < SYM_WAYS; way++) begin
      ram_wdata[way] = wr_base;
      ram_wdata[way][wr_loc.slot] = wr_code;
      ram_we[way] = wr_req && (wr_loc.way == way[0]);
      ram_addr[way] = wr_loc.bucket;
      if (state_q == ST_INIT) begin
        ram_wdata[way] = '0;
        ram_we[way] = 1'b1;
        ram_addr[way] = sweep_q;
      end
    end
  end

  // Reads wait for a free cycle of the shared port. The data is valid only in the cycle after the grant, because
  // the next lookup overwrites it, so every read state hands over to the state that uses the data. The corrected
  // words are registered, so they stay valid for the one cycle that a state may settle for.
  assign table_rd_req = rd_req;
  assign table_rd_addr = rd_bucket;

  assign table_we = ram_we;
  assign table_addr = ram_addr;
  assign table_wdata = ram_wdata;

  // Sequence the host operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
      sweep_q <= '0;
      rsp_valid_q <= 1'b0;
      fail_q <= 1'b0;
      moves_q <= '0;
      step_q <= '0;
      path_q <= '0;
      cur_way_q <= 1'b0;
      cur_bucket_q <= '0;
      target_q <= '0;
      image_q <= '0;
      read_ways_q <= '0;
      use_fixed_q <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      fail_q <= 1'b0;
      use_fixed_q <= settle;
      if (table_grant) begin
        read_ways_q <= rd_req;
      end
      unique case (state_q)
        ST_INIT: begin
          sweep_q <= sweep_q + 1'b1;
          if (sweep_q == BUCKET_W'(CUCKOO_BUCKETS - 1)) begin
            state_q <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (accept) begin
            if (!req_supported) begin
              rsp_valid_q <= 1'b1;
            end else begin
              state_q <= ST_HOME_READ;
            end
            moves_q <= '0;
            cur_way_q <= 1'b0;
            cur_bucket_q <= bucket_hash(req_data.id, 0);
          end
        end
        ST_HOME_READ: begin
          if (table_grant) begin
            state_q <= (by_id_q || !by_place(op_q)) ? ST_FIND : ST_READ_LOC;
          end
        end
        ST_READ_LOC: begin
          if (!settle) begin
            rsp_valid_q <= 1'b1;
            state_q <= ST_IDLE;
          end
        end
        ST_FIND: begin
          if (settle) begin
            state_q <= ST_FIND;
          end else if ((op_q == HOST_INSERT) && !(|match) && !(|empty)) begin
            path_q[0] <= '{way: 1'b0, bucket: home_q[0], slot: victim_slot};
            moves_q <= SYM_MOVES_W'(1);
            cur_way_q <= 1'b1;
            cur_bucket_q <= victim_alt;
            if (dead_end) begin
              rsp_valid_q <= 1'b1;
              fail_q <= 1'b1;
              moves_q <= '0;
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_WALK_READ;
            end
          end else begin
            rsp_valid_q <= 1'b1;
            state_q <= ST_IDLE;
          end
        end
        ST_WALK_READ: begin
          if (table_grant) begin
            state_q <= ST_WALK_CHECK;
          end
        end
        // The walk only reads, so a failed insert leaves the table as it was
        ST_WALK_CHECK: begin
          if (settle) begin
            state_q <= ST_WALK_CHECK;
          end else if (|walk_empty) begin
            target_q <= '{way: cur_way_q, bucket: cur_bucket_q, slot: walk_empty[0] ? 1'b0 : 1'b1};
            image_q  <= ram_code[cur_way_q];
            step_q   <= moves_q - 1'b1;
            state_q  <= ST_MOVE_READ;
          end else if ((moves_q == MAX_MOVES) || dead_end) begin
            rsp_valid_q <= 1'b1;
            fail_q <= 1'b1;
            state_q <= ST_IDLE;
          end else begin
            path_q[moves_q[SYM_MOVES_W-2:0]] <= '{
                way: cur_way_q,
                bucket: cur_bucket_q,
                slot: victim_slot
            };
            moves_q <= moves_q + 1'b1;
            cur_way_q <= !cur_way_q;
            cur_bucket_q <= victim_alt;
            state_q <= ST_WALK_READ;
          end
        end
        // Move entries from the free end of the path back to its start. Each entry is written at its new
        // place before its old place is overwritten, and a lookup reads both ways in one cycle, so every
        // lookup finds the entry in at least one place however long the engine waits between moves.
        ST_MOVE_READ: begin
          if (table_grant) begin
            state_q <= ST_MOVE_WRITE;
          end
        end
        ST_MOVE_WRITE: begin
          if (!settle) begin
            image_q  <= ram_code[source_loc.way];
            target_q <= source_loc;
            step_q   <= step_q - 1'b1;
            state_q  <= (step_q == '0) ? ST_PLACE : ST_MOVE_READ;
          end
        end
        ST_PLACE: begin
          rsp_valid_q <= 1'b1;
          state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Capture the request
  always_ff @(posedge clk) begin
    if (accept) begin
      op_q <= host.req.op;
      by_id_q <= req_by_id;
      loc_q <= req_loc;
      id_q <= req_data.id;
      own_entry_q <= req_entry;
      own_code_q <= req_code ^ req_flip;
      home_q[0] <= bucket_hash(req_data.id, 0);
      home_q[1] <= bucket_hash(req_data.id, 1);
    end
  end

  // Form the response. A search, delete or insert keeps the ECC error of every bucket it read, so the command ends
  // with it even when a later step reads clean words.
  always_ff @(posedge clk) begin
    unique case (state_q)
      ST_IDLE: begin
        rsp_error_q <= 1'b1;
        rsp_ecc_error_q <= 1'b0;
        rsp_data_q <= '0;
      end
      ST_READ_LOC: begin
        rsp_error_q <= 1'b0;
        rsp_ecc_error_q <= (op_q == HOST_READ) && ram_bad[loc_q.way][loc_q.slot];
        rsp_data_q <= '{
            existed: 1'b0,
            moves: '0,
            loc: loc_q,
            entry: (op_q == HOST_WRITE) ? own_entry_q : ram_rdata[loc_q.way][loc_q.slot]
        };
      end
      ST_FIND: begin
        rsp_error_q <= (op_q == HOST_INSERT) ? (!(|match) && !(|empty) && dead_end) : !(|match);
        rsp_ecc_error_q <= rsp_ecc_error_q || read_bad;
        rsp_data_q <= '{
            existed: |match,
            moves: '0,
            loc: (|match) ? match_loc : empty_loc,
            entry: (op_q == HOST_INSERT) ? own_entry_q : ram_rdata[match_loc.way][match_loc.slot]
        };
        if ((op_q == HOST_INSERT) && !(|match) && !(|empty) && dead_end) begin
          rsp_data_q <= '0;
        end
      end
      ST_WALK_CHECK: begin
        rsp_error_q <= 1'b1;
        rsp_ecc_error_q <= rsp_ecc_error_q || read_bad;
        rsp_data_q <= '{existed: 1'b0, moves: moves_q, loc: '0, entry: '0};
      end
      ST_PLACE: begin
        rsp_error_q <= 1'b0;
        rsp_data_q <= '{existed: 1'b0, moves: moves_q, loc: target_q, entry: own_entry_q};
      end
      default: ;
    endcase
  end

  assign host.req_ready = (state_q == ST_IDLE);
  assign host.rsp_valid = rsp_valid_q;
  assign host.rsp.error = rsp_error_q;
  assign host.rsp.ecc_error = rsp_ecc_error_q;
  assign host.rsp.rdata = {{(HOST_DATA_W - RDATA_W) {1'b0}}, rsp_data_q};
  assign insert_fail = fail_q;
  assign init_done = (state_q != ST_INIT);

endmodule
