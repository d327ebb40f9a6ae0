// Register block checks

module sng_regs_chk
  import sng_pkg::*;
  import sng_regs_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic      [REG_DATA_W-1:0] s_axil_wdata,
    input logic      [REG_STRB_W-1:0] s_axil_wstrb,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic      [           1:0] s_axil_bresp,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_bready,
    input logic      [REG_ADDR_W-1:0] s_axil_araddr,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic      [REG_DATA_W-1:0] s_axil_rdata,
    input logic      [           1:0] s_axil_rresp,
    input logic                       s_axil_rvalid,
    input logic                       s_axil_rready,
    input logic                       reg_write,
    input logic                       irq,
    input logic      [HOST_PORTS-1:0] host_req_valid,
    input logic      [HOST_PORTS-1:0] host_req_ready,
    input host_req_t                  host_req,
    input logic                       window_timeout,
    input logic                       note_valid,
    input host_req_t                  note_cmd,
    input logic                       note_busy,
    input logic                       note_hold,
    input logic                       bg_req_valid,
    input logic                       init_done,
    input logic                       ecc_status,
    input logic                       ecc_status_clear,
    input logic                       ecc_sticky_found,
    input logic                       ecc_rebuild,
    input logic                       ecc_shared_count,
    input logic                       inject_used,
    input logic      [HOST_PORTS-1:0] answer_owed,
    input logic                       bg_answer_owed,
    input logic                       owed_wait,
    input ecc_report_t [ECC_UNITS*ECC_REPORTS-1:0] ecc_reports
);

  localparam int unsigned WRITE_RESPONSE_CYCLES = 2;
  localparam int unsigned READ_RESPONSE_CYCLES = 2;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic address_open;
  logic data_open;
  logic write_start;
  logic read_open;
  logic reset_q;
  logic lookback_off;
  logic host_waiting;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;
  assign host_waiting = |(host_req_valid & ~host_req_ready);

  // Track the open transactions
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  // Turn off every property that looks at an earlier cycle in the first cycle after a reset as well, because after
  // a reset of one edge the cycle before it still holds the values from before the reset. disable iff reads current
  // values, which for an rst_n driven at the clock edge already belong to the next cycle, so the condition goes
  // through $sampled.
  assign lookback_off = !rst_n || reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_open <= 1'b0;
      data_open    <= 1'b0;
      read_open    <= 1'b0;
    end else begin
      if (aw_fire) begin
        address_open <= 1'b1;
      end else if (b_fire) begin
        address_open <= 1'b0;
      end
      if (w_fire) begin
        data_open <= 1'b1;
      end else if (b_fire) begin
        data_open <= 1'b0;
      end
      if (ar_fire) begin
        read_open <= 1'b1;
      end else if (r_fire) begin
        read_open <= 1'b0;
      end
    end
  end

  assign write_start = (aw_fire || address_open) && (w_fire || data_open) && !(address_open && data_open);

  default clocking cb @(posedge clk);
  endclocking

  // Nothing is accepted, answered or raised in reset, from its first cycle, and nothing is answered after it
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready
                                         && !s_axil_arready);
  a_no_response_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);
  a_no_irq_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !irq);
  a_no_write_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !reg_write);
  a_idle_after_reset :
  assert property (disable iff (1'b0) !rst_n ##1 1'b1 |-> !s_axil_bvalid && !s_axil_rvalid);

  default disable iff (!rst_n);

  // Master holds its requests
  a_aw_held :
  assert property (disable iff ($sampled(lookback_off))
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_held :
  assert property (disable iff ($sampled(lookback_off)) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_held :
  assert property (disable iff ($sampled(lookback_off))
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // Readies are high exactly while their channel is free and rst_n is high
  a_aw_ready :
  assert property (s_axil_awready == (rst_n && !reset_q && !address_open));
  a_w_ready :
  assert property (s_axil_wready == (rst_n && !reset_q && !data_open));
  a_ar_ready :
  assert property (s_axil_arready == (rst_n && !reset_q && !read_open));

  // Responses stay until taken
  a_b_held :
  assert property (disable iff ($sampled(lookback_off))
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (disable iff ($sampled(lookback_off)) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // One transaction at a time, each with one response
  a_one_write :
  assert property (aw_fire |-> !address_open);
  a_one_data :
  assert property (w_fire |-> !data_open);
  a_one_read :
  assert property (ar_fire |-> !read_open);
  a_b_after_write :
  assert property (s_axil_bvalid |-> address_open && data_open);
  a_r_after_read :
  assert property (s_axil_rvalid |-> read_open);
  a_write_answered :
  assert property (disable iff ($sampled(lookback_off)) write_start |-> ##WRITE_RESPONSE_CYCLES s_axil_bvalid);
  a_write_made :
  assert property (disable iff ($sampled(lookback_off)) write_start |=> reg_write);
  a_write_once :
  assert property (disable iff ($sampled(lookback_off)) reg_write |-> $past(write_start));
  a_b_after_made :
  assert property (disable iff ($sampled(lookback_off)) $rose(s_axil_bvalid) |-> $past(reg_write));
  a_read_answered :
  assert property (disable iff ($sampled(lookback_off)) ar_fire |-> ##READ_RESPONSE_CYCLES s_axil_rvalid);
  a_resp_code :
  assert property (s_axil_bvalid |-> (s_axil_bresp == 2'b00) || (s_axil_bresp == 2'b10));

  // Table requests go to one unit, after init, and hold until taken or timed out
  a_one_unit :
  assert property ($onehot0(host_req_valid));
  a_unit_after_init :
  assert property (|host_req_valid |-> init_done);
  a_unit_held :
  assert property (disable iff ($sampled(lookback_off)) host_waiting |=> (|host_req_valid && $stable(
      host_req_valid
  ) && $stable(
      host_req
  )) || window_timeout);

  // Table notes: one per started command, busy until it ends, and every unit request announced
  logic note_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_seen_q <= 1'b0;
    end else if (note_valid) begin
      note_seen_q <= 1'b1;
    end else if (!note_busy) begin
      note_seen_q <= 1'b0;
    end
  end

  a_note_busy :
  assert property (note_valid |-> note_busy);
  a_note_once :
  assert property (note_valid |-> !note_seen_q);
  a_note_before_request :
  assert property (|host_req_valid |-> note_busy && (note_seen_q || note_valid));
  a_note_request_word :
  assert property (|host_req_valid |-> host_req == note_cmd);
  a_note_stable :
  assert property (disable iff ($sampled(lookback_off)) note_busy |-> $stable(note_cmd) || !$past(note_busy));

  // Scrub holds: every request waits for the verdict a cycle after its announcement, and a held one stays busy
  logic sent;
  logic verdict_q;

  assign sent = (|host_req_valid) || bg_req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_q <= 1'b0;
    end else if (note_valid) begin
      verdict_q <= 1'b1;
    end else if (sent || !note_busy) begin
      verdict_q <= 1'b0;
    end
  end

  a_announced_not_sent :
  assert property (note_valid |-> !sent);
  a_sent_after_verdict :
  assert property (disable iff ($sampled(lookback_off)) sent && !$past(sent) |-> $past(verdict_q && !note_hold));
  a_held_not_sent :
  assert property (disable iff ($sampled(lookback_off)) verdict_q && !sent && note_hold |=> !sent);
  a_held_then_sent :
  assert property (disable iff ($sampled(lookback_off))
    verdict_q && !sent && !note_hold |=> sent || !note_busy || owed_wait);

  // A port that owes a late answer gets no request until the answer has come
  a_owed_port_quiet :
  assert property (!(|(host_req_valid & answer_owed)));
  a_owed_bank_quiet :
  assert property (bg_req_valid |-> !bg_answer_owed);

  // ECC status: rebuild pulses once for each clear of a set bit, a meeting error keeps it set
  a_rebuild_after_clear :
  assert property (disable iff ($sampled(lookback_off)) ecc_rebuild |-> $past(ecc_status_clear && ecc_status));
  a_rebuild_pulse :
  assert property (disable iff ($sampled(lookback_off)) ecc_rebuild |=> !ecc_rebuild);
  a_status_kept :
  assert property (disable iff ($sampled(lookback_off)) ecc_sticky_found |=> ecc_status);

  // Injection rides only on a write, insert or delete
  a_flip_on_write :
  assert property (|host_req_valid && host_req.flip.valid |-> host_req.op != HOST_READ);

  c_ecc_shared_count :
  cover property (ecc_shared_count);
  c_ecc_clear_meets_error :
  cover property (ecc_status_clear && ecc_sticky_found);
  c_inject_used :
  cover property (inject_used);

  // Basis errors with and without the status
  logic ecc_basis_status;
  logic ecc_basis_quiet;

  always_comb begin
    ecc_basis_status = 1'b0;
    ecc_basis_quiet  = 1'b0;
    for (int unsigned index = 0; index < ECC_UNITS * ECC_REPORTS; index++) begin
      if (ecc_reports[index].valid && ecc_reports[index].uncorrectable
          && (ecc_reports[index].mem == ECC_MEM_LEG_BASIS)) begin
        ecc_basis_status |= !ecc_reports[index].count_only;
        ecc_basis_quiet  |= ecc_reports[index].count_only;
      end
    end
  end

  c_ecc_basis_sets_status :
  cover property (disable iff ($sampled(lookback_off)) ecc_basis_status && !ecc_status ##1 ecc_status);
  c_ecc_basis_without_price :
  cover property (disable iff ($sampled(lookback_off))
    ecc_basis_quiet && !ecc_sticky_found && !ecc_status ##1 !ecc_status);

endmodule

bind sng_regs sng_regs_chk u_sng_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .reg_write     (reg_write),
    .irq           (irq),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_req      (host_req),
    .window_timeout(window_timeout),
    .note_valid    (table_note.cmd_valid),
    .note_cmd      (table_note.cmd),
    .note_busy     (table_note.busy),
    .note_hold     (table_note.hold),
    .bg_req_valid  (basket_bg.req_valid),
    .init_done     (init_done),
    .ecc_status      (u_ecc.ecc_uncorrectable),
    .ecc_status_clear(u_ecc.ecc_status_clear),
    .ecc_sticky_found(u_ecc.sticky_found),
    .ecc_rebuild     (u_ecc.ecc_rebuild),
    .ecc_shared_count(u_ecc.ecc_step_q[sng_pkg::ECC_MEM_LIST][sng_regs_pkg::EV_ECC_CORRECTED] > 1),
    .inject_used     (inject_used),
    .answer_owed     (u_window.answer_owed),
    .bg_answer_owed  (u_window.bg_answer_owed),
    .owed_wait       ((u_window.to_bank && u_window.bg_answer_owed)
                      || (!u_window.to_bank && |(u_window.answer_owed & (HOST_PORTS'(1) << u_window.port)))),
    .ecc_reports     (u_ecc.report_q)
);
