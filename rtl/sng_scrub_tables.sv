// Scrubber lists and basket words

module sng_scrub_tables
  import sng_pkg::*;
  import sng_scrub_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
           sng_host_if.unit           host,
           sng_ecc_if.unit            ecc,
           sng_scrub_read_if.tables   read,
           sng_scrub_patrol_if.tables patrol,
    output logic                      init_done
);

  localparam int unsigned WEIGHT_SETS = 2;
  localparam int unsigned SETS = SHADOW_EN ? WEIGHT_SETS : 1;
  localparam int unsigned ENTRY_W = SCRUB_ENTRY_CODE_W;
  localparam int unsigned BASKET_WORD_W = SCRUB_BASKET_CODE_W;
  localparam int unsigned HOST_SET_BIT = BASKET_W;
  localparam int unsigned SWEEP_W = $clog2(SCRUB_ENTRIES / LIST_GROUPS);

  // Decode the host access
  host_req_t                   host_req;
  logic                        host_take;
  logic                        host_is_list;
  logic                        host_is_basket;
  logic      [            0:0] host_set;
  logic                        host_error;
  logic      [WEIGHT_SETS-1:0] host_list_use;
  logic      [WEIGHT_SETS-1:0] host_basket_use;
  logic                        host_write;

  assign host_req = host.req;
  assign host_take = host.req_valid && host.req_ready;
  assign host_is_list = (host_req.table_sel == TBL_SCRUB_LIST0) || (host_req.table_sel == TBL_SCRUB_LIST1);
  assign host_is_basket = host_req.table_sel == TBL_SCRUB_BASKET;
  assign host_write = host_req.op == HOST_WRITE;

  always_comb begin
    host_set = '0;
    if (host_is_list) begin
      host_set = host_req.table_sel == TBL_SCRUB_LIST1;
    end else begin
      host_set = host_req.addr[HOST_SET_BIT];
    end
  end

  always_comb begin
    host_error = 1'b0;
    if (!(host_is_list || host_is_basket)) begin
      host_error = 1'b1;
    end
    if (!(host_req.op == HOST_READ || host_req.op == HOST_WRITE)) begin
      host_error = 1'b1;
    end
    if (host_is_list && host_req.addr >= HOST_ADDR_W'(SCRUB_ENTRIES)) begin
      host_error = 1'b1;
    end
    if (host_is_basket && host_req.addr[HOST_ADDR_W-1:HOST_SET_BIT+1] != '0) begin
      host_error = 1'b1;
    end
    if (32'(host_set) >= SETS) begin
      host_error = 1'b1;
    end
  end

  for (genvar set = 0; set < WEIGHT_SETS; set++) begin : g_host_use
    assign host_list_use[set]   = host_take && !host_error && host_is_list && (32'(host_set) == set);
    assign host_basket_use[set] = host_take && !host_error && host_is_basket && (32'(host_set) == set);
  end

  // Clear the lists and basket words after reset
  // Every list group takes the same address in one cycle, so both sets are swept in a group's depth of cycles. The
  // basket words wrap around and are written twice.
  logic [SWEEP_W-1:0] sweep_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q   <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == '1) begin
        init_done <= 1'b1;
      end
    end
  end

  // Encode host writes, flipping the bits that ECC_INJECT armed
  logic [      ENTRY_W-1:0] host_list_code;
  logic [BASKET_WORD_W-1:0] host_basket_code;
  logic [      ENTRY_W-1:0] host_list_plain;
  logic [BASKET_WORD_W-1:0] host_basket_plain;

  sng_secded_enc #(
      .DATA_W(SCRUB_ENTRY_W)
  ) u_list_enc (
      .data(host_req.wdata[SCRUB_ENTRY_W-1:0]),
      .code(host_list_plain)
  );

  sng_secded_enc #(
      .DATA_W(SCRUB_BASKET_W)
  ) u_basket_enc (
      .data(host_req.wdata[SCRUB_BASKET_W-1:0]),
      .code(host_basket_plain)
  );

  assign host_list_code   = host_list_plain ^ ecc_flip_mask(host_req.flip) [ENTRY_W-1:0];
  assign host_basket_code = host_basket_plain ^ ecc_flip_mask(host_req.flip) [BASKET_WORD_W-1:0];

  // Share the weight-set memories, in the order sweep, forced patrol cycle, host, pass and free patrol cycle
  // Nothing reads set 1 in the lean build
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WEIGHT_SETS-1:0][      ENTRY_W-1:0] list_rd_data;
  logic [WEIGHT_SETS-1:0][BASKET_WORD_W-1:0] basket_rd_data;
  logic [WEIGHT_SETS-1:0]                    list_patrol;
  logic [WEIGHT_SETS-1:0]                    list_pass;
  logic [WEIGHT_SETS-1:0]                    basket_patrol;
  logic [WEIGHT_SETS-1:0]                    basket_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read.list_grant = read.list_valid && !host_list_use[read.set] && !patrol.forced;
  assign read.word_grant = read.word_read && !host_basket_use[read.set] && !patrol.forced;

  always_comb begin
    if (patrol.basket) begin
      patrol.free = !host_basket_use[patrol.set] && !(read.word_read && (read.set == patrol.set));
    end else begin
      patrol.free = !host_list_use[patrol.set] && !(read.list_valid && (read.set == patrol.set));
    end
  end

  for (genvar set = 0; set < WEIGHT_SETS; set++) begin : g_port_use
    assign list_patrol[set]   = patrol.issue && !patrol.basket && (32'(patrol.set) == set);
    assign basket_patrol[set] = patrol.issue && patrol.basket && (32'(patrol.set) == set);
    assign list_pass[set]     = read.list_grant && (32'(read.set) == set);
    assign basket_pass[set]   = read.word_grant && (32'(read.set) == set);
  end

  // Read set 1 as zero when it is not built
  for (genvar set = SETS; set < WEIGHT_SETS; set++) begin : g_unbuilt
    assign list_rd_data[set]   = '0;
    assign basket_rd_data[set] = '0;
  end

  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic                     list_en;
    logic                     list_we;
    logic [ SCRUB_ADDR_W-1:0] list_addr;
    logic [      ENTRY_W-1:0] list_wr_data;
    logic                     basket_en;
    logic                     basket_we;
    logic [     BASKET_W-1:0] basket_addr;
    logic [BASKET_WORD_W-1:0] basket_wr_data;

    always_comb begin
      list_en      = 1'b1;
      list_we      = 1'b1;
      list_addr    = SCRUB_ADDR_W'(sweep_q);
      list_wr_data = '0;
      if (init_done) begin
        list_en   = host_list_use[set] || list_patrol[set] || list_pass[set];
        list_we   = (host_list_use[set] && host_write) || (list_patrol[set] && patrol.writing);
        list_addr = read.list_addr;
        if (host_list_use[set]) begin
          list_addr = host_req.addr[SCRUB_ADDR_W-1:0];
        end else if (list_patrol[set]) begin
          list_addr = patrol.addr;
        end
        list_wr_data = host_list_use[set] ? host_list_code : patrol.code[ENTRY_W-1:0];
      end
    end

    sng_ram_1rw_tree #(
        .DEPTH (SCRUB_ENTRIES),
        .WIDTH (ENTRY_W),
        .GROUPS(LIST_GROUPS)
    ) u_list (
        .clk    (clk),
        .rst_n  (rst_n),
        .en     (list_en),
        .we     (list_we),
        .clear  (!init_done),
        .addr   (list_addr),
        .wr_data(list_wr_data),
        .rd_data(list_rd_data[set])
    );

    always_comb begin
      basket_en      = 1'b1;
      basket_we      = 1'b1;
      basket_addr    = sweep_q[BASKET_W-1:0];
      basket_wr_data = '0;
      if (init_done) begin
        basket_en   = host_basket_use[set] || basket_patrol[set] || basket_pass[set];
        basket_we   = (host_basket_use[set] && host_write) || (basket_patrol[set] && patrol.writing);
        basket_addr = read.basket;
        if (host_basket_use[set]) begin
          basket_addr = host_req.addr[BASKET_W-1:0];
        end else if (basket_patrol[set]) begin
          basket_addr = patrol.addr[BASKET_W-1:0];
        end
        basket_wr_data = host_basket_use[set] ? host_basket_code : patrol.code;
      end
    end

    sng_ram_1rw #(
        .DEPTH(BASKETS),
        .WIDTH(BASKET_WORD_W)
    ) u_basket (
        .clk    (clk),
        .en     (basket_en),
        .we     (basket_we),
        .addr   (basket_addr),
        .wr_data(basket_wr_data),
        .rd_data(basket_rd_data[set])
    );
  end

  // Follow each read to its word and decode it
  typedef enum logic [1:0] {
    READER_PASS,
    READER_PATROL,
    READER_HOST
  } reader_e;

  typedef struct packed {
    logic                    valid;
    reader_e                 reader;
    logic [SCRUB_ADDR_W-1:0] addr;
  } read_track_t;

  read_track_t  [WEIGHT_SETS-1:0][  LIST_LATENCY-1:0] list_track_q;
  read_track_t  [WEIGHT_SETS-1:0]                     basket_track_q;
  read_track_t  [WEIGHT_SETS-1:0]                     list_arrive;
  scrub_entry_t [WEIGHT_SETS-1:0]                     list_dec_data;
  logic         [WEIGHT_SETS-1:0][       ENTRY_W-1:0] list_dec_code;
  logic         [WEIGHT_SETS-1:0]                     list_dec_corrected;
  logic         [WEIGHT_SETS-1:0]                     list_dec_bad;
  logic         [WEIGHT_SETS-1:0][SCRUB_BASKET_W-1:0] basket_dec_data;
  logic         [WEIGHT_SETS-1:0][ BASKET_WORD_W-1:0] basket_dec_code;
  logic         [WEIGHT_SETS-1:0]                     basket_dec_corrected;
  logic         [WEIGHT_SETS-1:0]                     basket_dec_bad;
  ecc_report_t  [ECC_REPORTS-1:0]                     report_q;

  for (genvar set = SETS; set < WEIGHT_SETS; set++) begin : g_unbuilt_read
    assign list_track_q[set]         = '0;
    assign basket_track_q[set]       = '0;
    assign list_dec_data[set]        = '0;
    assign list_dec_code[set]        = '0;
    assign list_dec_corrected[set]   = 1'b0;
    assign list_dec_bad[set]         = 1'b0;
    assign basket_dec_data[set]      = '0;
    assign basket_dec_code[set]      = '0;
    assign basket_dec_corrected[set] = 1'b0;
    assign basket_dec_bad[set]       = 1'b0;
  end

  for (genvar set = 0; set < SETS; set++) begin : g_read
    read_track_t list_issue;
    read_track_t basket_issue;

    always_comb begin
      list_issue        = '0;
      list_issue.valid  = init_done && !((host_list_use[set] && host_write) || (list_patrol[set] && patrol.writing));
      list_issue.valid  = list_issue.valid && (host_list_use[set] || list_patrol[set] || list_pass[set]);
      list_issue.reader = READER_PASS;
      list_issue.addr   = read.list_addr;
      if (host_list_use[set]) begin
        list_issue.reader = READER_HOST;
        list_issue.addr   = host_req.addr[SCRUB_ADDR_W-1:0];
      end else if (list_patrol[set]) begin
        list_issue.reader = READER_PATROL;
        list_issue.addr   = patrol.addr;
      end

      basket_issue = '0;
      basket_issue.valid = init_done &&
          !((host_basket_use[set] && host_write) || (basket_patrol[set] && patrol.writing));
      basket_issue.valid = basket_issue.valid && (host_basket_use[set] || basket_patrol[set] || basket_pass[set]);
      basket_issue.reader = READER_PASS;
      basket_issue.addr = SCRUB_ADDR_W'(read.basket);
      if (host_basket_use[set]) begin
        basket_issue.reader = READER_HOST;
        basket_issue.addr   = SCRUB_ADDR_W'(host_req.addr[BASKET_W-1:0]);
      end else if (basket_patrol[set]) begin
        basket_issue.reader = READER_PATROL;
        basket_issue.addr   = SCRUB_ADDR_W'(patrol.addr[BASKET_W-1:0]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        list_track_q[set]   <= '0;
        basket_track_q[set] <= '0;
      end else begin
        list_track_q[set]   <= {list_track_q[set][LIST_LATENCY-2:0], list_issue};
        basket_track_q[set] <= basket_issue;
      end
    end

    sng_secded_dec #(
        .DATA_W(SCRUB_ENTRY_W)
    ) u_list_dec (
        .code         (list_rd_data[set]),
        .data         (list_dec_data[set]),
        .code_fixed   (list_dec_code[set]),
        .corrected    (list_dec_corrected[set]),
        .uncorrectable(list_dec_bad[set])
    );

    sng_secded_dec #(
        .DATA_W(SCRUB_BASKET_W)
    ) u_basket_dec (
        .code         (basket_rd_data[set]),
        .data         (basket_dec_data[set]),
        .code_fixed   (basket_dec_code[set]),
        .corrected    (basket_dec_corrected[set]),
        .uncorrectable(basket_dec_bad[set])
    );
  end

  for (genvar set = 0; set < WEIGHT_SETS; set++) begin : g_arrive
    assign list_arrive[set] = list_track_q[set][LIST_LATENCY-1];
  end

  // Report every error a cycle after its word arrives, one lane per memory and set. Idle lanes are all zero, as the
  // pass address and the read word are not reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      for (int set = 0; set < WEIGHT_SETS; set++) begin
        report_q[set] <= '{
            count_only: 1'b0,
            valid: list_arrive[set].valid && (list_dec_corrected[set] || list_dec_bad[set]),
            uncorrectable: list_arrive[set].valid && list_dec_bad[set],
            mem: ECC_MEM_SCRUB_LIST,
            set: 1'(set),
            slice: '0,
            addr: list_arrive[set].valid ? ECC_ADDR_W'(list_arrive[set].addr) : '0
        };
        report_q[WEIGHT_SETS+set] <= '{
            count_only: 1'b0,
            valid: basket_track_q[set].valid && (basket_dec_corrected[set] || basket_dec_bad[set]),
            uncorrectable: basket_track_q[set].valid && basket_dec_bad[set],
            mem: ECC_MEM_SCRUB_BASKET,
            set: 1'(set),
            slice: '0,
            addr: basket_track_q[set].valid ? ECC_ADDR_W'(basket_track_q[set].addr) : '0
        };
      end
    end
  end

  assign ecc.report = report_q;

  // Hand the pass its words of the set it reads
  assign read.list_data = list_dec_data[read.set];
  assign read.list_bad = list_dec_bad[read.set];
  assign read.word = scrub_basket_t'(basket_dec_data[read.set]);
  assign read.word_bad = basket_dec_bad[read.set];

  // Show the patrol its own words and any host write to its row
  assign patrol.arrive = patrol.basket ?
      (basket_track_q[patrol.set].valid && (basket_track_q[patrol.set].reader == READER_PATROL)) :
      (list_arrive[patrol.set].valid && (list_arrive[patrol.set].reader == READER_PATROL));
  assign patrol.corrected = patrol.basket ? basket_dec_corrected[patrol.set] : list_dec_corrected[patrol.set];
  assign patrol.fixed = patrol.basket ? basket_dec_code[patrol.set] : BASKET_WORD_W'(list_dec_code[patrol.set]);

  always_comb begin
    if (patrol.basket) begin
      patrol.host_write = host_basket_use[patrol.set] && host_write &&
          (host_req.addr[BASKET_W-1:0] == patrol.addr[BASKET_W-1:0]);
    end else begin
      patrol.host_write = host_list_use[patrol.set] && host_write && (host_req.addr[SCRUB_ADDR_W-1:0] == patrol.addr);
    end
  end

  // Answer the host when a list read would arrive
  // Every answer waits as long as a list read, so answers leave in the order of their commands. A basket word is
  // carried beside them from the cycle after its read.
  typedef enum logic [1:0] {
    HOST_DATA_NONE,
    HOST_DATA_LIST,
    HOST_DATA_BASKET
  } host_data_e;

  logic       [LIST_LATENCY-1:0]                     host_valid_q;
  host_data_e [LIST_LATENCY-1:0]                     host_data_q;
  logic       [LIST_LATENCY-1:0][               0:0] host_data_set_q;
  logic       [LIST_LATENCY-1:0]                     host_error_q;
  logic       [LIST_LATENCY-1:1][SCRUB_BASKET_W-1:0] host_basket_q;
  logic       [LIST_LATENCY-1:1]                     host_basket_bad_q;
  host_data_e                                        host_data;

  // Ports are gated by the reset itself, because the flops behind them clear only at its first edge. A forced patrol
  // cycle refuses the host.
  assign host.req_ready = rst_n && init_done && !patrol.forced;

  always_comb begin
    host_data = HOST_DATA_NONE;
    if (host_take && !host_error && !host_write) begin
      host_data = host_is_list ? HOST_DATA_LIST : HOST_DATA_BASKET;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid_q <= '0;
      host_data_q  <= {LIST_LATENCY{HOST_DATA_NONE}};
    end else begin
      host_valid_q <= {host_valid_q[LIST_LATENCY-2:0], host_take};
      host_data_q  <= {host_data_q[LIST_LATENCY-2:0], host_data};
    end
  end

  always_ff @(posedge clk) begin
    host_error_q      <= {host_error_q[LIST_LATENCY-2:0], host_error};
    host_data_set_q   <= {host_data_set_q[LIST_LATENCY-2:0], host_set};
    host_basket_q     <= {host_basket_q[LIST_LATENCY-2:1], basket_dec_data[host_data_set_q[0]]};
    host_basket_bad_q <= {host_basket_bad_q[LIST_LATENCY-2:1], basket_dec_bad[host_data_set_q[0]]};
  end

  assign host.rsp_valid = host_valid_q[LIST_LATENCY-1];

  always_comb begin
    host.rsp.error     = host_error_q[LIST_LATENCY-1];
    host.rsp.ecc_error = 1'b0;
    host.rsp.rdata     = '0;
    unique case (host_data_q[LIST_LATENCY-1])
      HOST_DATA_LIST: begin
        host.rsp.rdata     = HOST_DATA_W'(list_dec_data[host_data_set_q[LIST_LATENCY-1]]);
        host.rsp.ecc_error = list_dec_bad[host_data_set_q[LIST_LATENCY-1]];
      end
      HOST_DATA_BASKET: begin
        host.rsp.rdata     = HOST_DATA_W'(host_basket_q[LIST_LATENCY-1]);
        host.rsp.ecc_error = host_basket_bad_q[LIST_LATENCY-1];
      end
      default: begin
      end
    endcase
  end

endmodule
