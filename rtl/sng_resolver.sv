// Resolver and trigger output

module sng_resolver
  import sng_pkg::*;
  import sng_resolver_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Only the global trigger enable is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           sng_ctl_if.unit                      ctl,
           sng_stream_if.dst                    eval_in      [BANKS],
           sng_stream_if.dst                    verdict_msg,
           sng_pulse_if.src                     trig_sent,
    output logic             [      TRIG_W-1:0] m_trig_tdata,
    output logic                                m_trig_tvalid,
    input  logic                                m_trig_tready,
           sng_host_if.unit                     host,
           sng_drain_if.unit                    drain,
    output logic             [EV_OUT_COUNT-1:0] events,
    output logic                                init_done
);

  localparam int unsigned BLOCKED_W = 16;

  // Reset sweep of the configuration memories
  logic [ROW_W-1:0] sweep_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_row <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == ROW_W'(BANK_ROWS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Host access to the basket configuration
  host_req_t                host_req;
  logic                     host_ok;
  logic        [BANK_W-1:0] host_lane;
  logic        [ BANKS-1:0] lane_advance;
  logic        [ BANKS-1:0] host_request;
  logic        [ BANKS-1:0] host_en;
  logic                     host_take;
  logic                     rsp_pending;
  logic                     rsp_read;
  logic                     rsp_error;
  logic        [BANK_W-1:0] rsp_lane;
  basket_cfg_t [ BANKS-1:0] cfg_rdata;

  assign host_req = host.req;
  assign host_ok   = (host_req.table_sel == TBL_BASKET)
                   && ((host_req.op == HOST_READ) || (host_req.op == HOST_WRITE))
                   && (host_req.addr < HOST_ADDR_W'(BASKETS));
  assign host_lane = basket_bank(host_req.addr[BASKET_W-1:0]);

  // A lane gives its configuration port to the host only in a cycle where its pipeline moves
  assign host.req_ready = init_done && (!host_ok || lane_advance[host_lane]);
  assign host_take = host.req_valid && host.req_ready;

  // Pass each lane the host's request, and the port when that lane moves. Reading the lane's own advance rather than
  // the ready keeps the lane select off the path.
  always_comb begin
    for (int lane = 0; lane < BANKS; lane++) begin
      host_request[lane] = host.req_valid && init_done && host_ok && (host_lane == BANK_W'(lane));
      host_en[lane]      = host_request[lane] && lane_advance[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_pending <= 1'b0;
    end else begin
      rsp_pending <= host_take;
    end
  end

  always_ff @(posedge clk) begin
    if (host_take) begin
      rsp_read  <= host_ok && (host_req.op == HOST_READ);
      rsp_error <= !host_ok;
      rsp_lane  <= host_lane;
    end
  end

  assign host.rsp_valid = rsp_pending;
  assign host.rsp.error = rsp_error;
  assign host.rsp.ecc_error = 1'b0;
  assign host.rsp.rdata = rsp_read ? HOST_DATA_W'(cfg_rdata[rsp_lane]) : '0;

  // Lanes
  logic        [  BANKS-1:0]              head_valid;
  trig_msg_t   [  BANKS-1:0]              head_msg;
  logic        [  BANKS-1:0][EPOCH_W-1:0] head_epoch;
  logic        [  BANKS-1:0]              head_take;
  // Pushes and full flags are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  BANKS-1:0]              lane_push;
  trig_entry_t [  BANKS-1:0]              lane_push_entry;
  logic        [  BANKS-1:0]              lane_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  BANKS-1:0][        1:0] lane_blocked;
  logic        [  BANKS-1:0][ EPOCHS-1:0] lane_busy;
  logic                                   sent;
  /* verilator lint_off UNUSEDSIGNAL */
  trig_msg_t                              sent_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   sent_trigger;
  logic        [ BANK_W-1:0]              sent_lane;
  logic        [EPOCH_W-1:0]              sent_epoch;

  for (genvar lane = 0; lane < BANKS; lane++) begin : g_lane
    logic  lane_eval_ready;
    eval_t lane_eval;

    assign lane_eval           = eval_in[lane].data;
    assign eval_in[lane].ready = lane_eval_ready;

    sng_resolver_lane u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .trigger_enable(cfg.trigger_enable),
        .inhibit       (ctl.inhibit),
        .slot_state    (ctl.slot_state),
        .slot_release  (ctl.slot_release),
        .eval_valid    (eval_in[lane].valid),
        .eval          (lane_eval),
        .eval_ready    (lane_eval_ready),
        .sweeping      (!init_done),
        .sweep_row     (sweep_row),
        .host_request  (host_request[lane]),
        .host_en       (host_en[lane]),
        .host_write    (host_req.op == HOST_WRITE),
        .host_row      (basket_row(host_req.addr[BASKET_W-1:0])),
        .host_wdata    (basket_cfg_t'(host_req.wdata[BASKET_CFG_W-1:0])),
        .cfg_rdata     (cfg_rdata[lane]),
        .advance       (lane_advance[lane]),
        .head_valid    (head_valid[lane]),
        .head_msg      (head_msg[lane]),
        .head_epoch    (head_epoch[lane]),
        .head_take     (head_take[lane]),
        .sent          (sent && sent_trigger && (sent_lane == BANK_W'(lane))),
        .sent_epoch    (sent_epoch),
        .push          (lane_push[lane]),
        .push_entry    (lane_push_entry[lane]),
        .queue_full    (lane_full[lane]),
        .blocked_sides (lane_blocked[lane]),
        .busy          (lane_busy[lane])
    );
  end

  // Merge onto the output stream
  logic verdict_take;

  sng_trigger_merge #(
      .LANES_IN(BANKS)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_valid   (head_valid),
      .lane_msg     (head_msg),
      .lane_epoch   (head_epoch),
      .lane_take    (head_take),
      .verdict_valid(verdict_msg.valid && init_done),
      .verdict_msg  (verdict_msg.data),
      .verdict_take (verdict_take),
      .m_trig_tdata (m_trig_tdata),
      .m_trig_tvalid(m_trig_tvalid),
      .m_trig_tready(m_trig_tready),
      .sent         (sent),
      .sent_msg     (sent_msg),
      .sent_trigger (sent_trigger),
      .sent_lane    (sent_lane),
      .sent_epoch   (sent_epoch)
  );

  assign verdict_msg.ready = verdict_take;

  assign trig_sent.valid = sent && sent_trigger;
  assign trig_sent.data = sent_msg.tag;

  // Blocked sides can come from every lane at once, so count them out one a cycle
  localparam int unsigned NOW_W = BANK_W + 2;

  logic [    NOW_W-1:0] blocked_now;
  logic [    NOW_W-1:0] blocked_new;
  logic [BLOCKED_W-1:0] blocked_held;
  logic [BLOCKED_W-1:0] blocked_backlog;

  always_comb begin
    blocked_now = '0;
    for (int lane = 0; lane < BANKS; lane++) begin
      blocked_now = blocked_now + NOW_W'(lane_blocked[lane][0]) + NOW_W'(lane_blocked[lane][1]);
    end
  end

  // Register the new sides apart and add them in the next cycle, because they come late in the cycle. The backlog
  // is the sum of both registers, so the event keeps its timing.
  assign blocked_backlog = blocked_held + BLOCKED_W'(blocked_new);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_new  <= '0;
      blocked_held <= '0;
    end else begin
      blocked_new  <= blocked_now;
      blocked_held <= blocked_backlog - BLOCKED_W'(blocked_backlog != '0);
    end
  end

  // Events
  always_comb begin
    events                 = '0;
    events[EV_OUT_TRIGGER] = sent && sent_trigger;
    events[EV_OUT_COMMIT]  = sent && !sent_trigger && (sent_msg.kind == MSG_COMMIT);
    events[EV_OUT_KILL]    = sent && !sent_trigger && (sent_msg.kind == MSG_KILL);
    events[EV_OUT_BLOCKED] = (blocked_backlog != '0);
  end

  // Work held per epoch
  always_comb begin
    drain.busy = '0;
    for (int lane = 0; lane < BANKS; lane++) begin
      drain.busy = drain.busy | lane_busy[lane];
    end
  end

  assign drain.inhibit_valid = 1'b0;
  assign drain.inhibit_epoch = '0;
  assign drain.sweep_done    = 1'b0;
  assign drain.sweep_token   = '0;

endmodule
