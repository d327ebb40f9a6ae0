// Register block

module sng_regs
  import sng_pkg::*;
  import sng_scrub_pkg::*;
  import sng_regs_pkg::*;
  import sng_regs_decode_pkg::*;
#(
    parameter bit NAV_PUB_EN = 1'b1,
    parameter bit SHADOW_EN  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Host registers
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_STRB_W-1:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    output cfg_t cfg,

    // Table ports
           sng_host_if.host                    lookup_host   [SLICES],
           sng_host_if.host                    leg_host      [SLICES],
           sng_host_if.host                    fanout_host   [SLICES],
           sng_host_if.host                    resolver_host,
           sng_host_if.host                    scrub_host,
           sng_host_if.host                    tracker_host,
           sng_bg_if.host                      basket_bg,
    output logic                  [BANK_W-1:0] basket_bg_bank,
           sng_table_note_if.regs              table_note,

    // Event pulses
    input logic [         LANES-1:0][EV_PARSE_COUNT-1:0] parse_events,
    input logic [         LANES-1:0][EV_TRACK_COUNT-1:0] track_events,
    input logic [        SLICES-1:0][EV_SLICE_COUNT-1:0] slice_events,
    input logic [  EV_OUT_COUNT-1:0]                     out_events,
    input logic [EV_SCRUB_COUNT-1:0]                     scrub_events,

    input  logic          init_done,
    input  logic          swap_active,
    input  scrub_status_t scrub_status,

    sng_ecc_if.regs     ecc    [ECC_UNITS],
    sng_ecc_ctl_if.regs ecc_ctl,

    output logic irq
);

  localparam int unsigned DATA_INDEX_W = $clog2(TBL_DATA_WORDS);

  // Front end
  logic                                            reg_write;
  logic        [  REG_ADDR_W-1:0]                  reg_write_addr;
  logic        [  REG_DATA_W-1:0]                  reg_write_data;
  logic        [  REG_STRB_W-1:0]                  reg_write_strb;
  logic                                            reg_write_error;
  logic        [  REG_ADDR_W-1:0]                  reg_read_addr;
  logic        [  REG_DATA_W-1:0]                  reg_read_data;
  logic                                            reg_read_error;
  logic                                            unused_prot;

  // Registers
  logic        [             2:0]                  ctrl;
  logic                                            swap_pulse;
  logic        [       LANES-1:0]                  lane_enable;
  logic        [       LANES-1:0]                  vlan_required;
  logic        [            15:0]                  max_frame;
  logic        [            15:0]                  frame_timeout;
  logic        [            15:0]                  gap_hold;
  logic        [       LANES-1:0][           15:0] udp_port;
  logic        [       LANES-1:0][           11:0] vlan_id;
  logic        [        ID_W-1:0]                  hash_seed;
  logic        [            15:0]                  time_prescale;
  logic        [            15:0]                  scrub_interval;
  logic        [            15:0]                  publish_interval;
  logic        [   IRQ_COUNT-1:0]                  irq_status;
  logic        [   IRQ_COUNT-1:0]                  irq_enable;
  logic        [   IRQ_COUNT-1:0]                  irq_source;
  logic        [   IRQ_COUNT-1:0]                  counter_irq;
  logic        [  REG_DATA_W-1:0]                  write_mask;
  logic        [  REG_DATA_W-1:0]                  write_bits;
  logic        [   IRQ_COUNT-1:0]                  irq_clear;
  logic                                            irq_q;

  // Table window
  logic                                            cmd_write;
  logic                                            data_write;
  logic        [DATA_INDEX_W-1:0]                  data_index;
  tbl_cmd_t                                        window_cmd;
  logic        [ HOST_DATA_W-1:0]                  window_data;
  logic                                            window_busy;
  logic                                            window_error;
  logic                                            window_ignored;
  logic                                            window_timeout;
  logic                                            window_done;
  logic        [  HOST_PORTS-1:0]                  host_req_valid;
  host_req_t                                       host_req;
  logic        [  HOST_PORTS-1:0]                  host_req_ready;
  logic        [  HOST_PORTS-1:0]                  host_rsp_valid;
  host_rsp_t   [  HOST_PORTS-1:0]                  host_rsp;
  logic                                            window_ecc_error;
  logic                                            inject_used;

  // ECC
  logic        [            15:0]                  patrol_interval;
  logic                                            inject_armed;
  table_e                                          inject_table;
  ecc_flip_t                                       inject_flip;
  ecc_report_t [   ECC_UNITS-1:0][ECC_REPORTS-1:0] ecc_report;
  logic                                            any_corrected;
  logic                                            any_uncorrectable;

  // Register groups
  sng_regs_access_if counter_access (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_regs_access_if ecc_access (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_ecc_count_if ecc_count (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Known addresses outside the counter and ECC groups
  function automatic logic is_plain_register(input logic [REG_ADDR_W-1:0] addr);
    logic known;

    known = is_range(addr, REG_LANE_FILTER, LANES) || is_range(addr, REG_TBL_DATA, TBL_DATA_WORDS);
    for (int unsigned index = 0; index < SINGLE_REGISTERS; index++) begin
      known |= is_register(addr, SINGLE_REGISTER_OFFSETS[index]);
    end
    return known;
  endfunction

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  sng_axil_slave u_axil (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .reg_write      (reg_write),
      .reg_write_addr (reg_write_addr),
      .reg_write_data (reg_write_data),
      .reg_write_strb (reg_write_strb),
      .reg_write_error(reg_write_error),
      .reg_read_addr  (reg_read_addr),
      .reg_read_data  (reg_read_data),
      .reg_read_error (reg_read_error)
  );

  assign reg_write_error = !is_plain_register(reg_write_addr) && !counter_access.write_hit
      && !ecc_access.write_hit;

  // Send every access to the counter and ECC groups
  assign counter_access.write = reg_write;
  assign counter_access.write_addr = reg_write_addr;
  assign counter_access.write_mask = write_mask;
  assign counter_access.write_bits = write_bits;
  assign counter_access.read_addr = reg_read_addr;

  assign ecc_access.write = reg_write;
  assign ecc_access.write_addr = reg_write_addr;
  assign ecc_access.write_mask = write_mask;
  assign ecc_access.write_bits = write_bits;
  assign ecc_access.read_addr = reg_read_addr;

  // Counter groups
  sng_regs_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .access      (counter_access),
      .ecc_count   (ecc_count),
      .parse_events(parse_events),
      .track_events(track_events),
      .slice_events(slice_events),
      .out_events  (out_events),
      .scrub_events(scrub_events),
      .irq_events  (counter_irq)
  );

  // ECC registers
  for (genvar unit = 0; unit < ECC_UNITS; unit++) begin : g_ecc_unit
    assign ecc_report[unit] = ecc[unit].report;
  end

  sng_regs_ecc u_ecc (
      .clk              (clk),
      .rst_n            (rst_n),
      .access           (ecc_access),
      .count            (ecc_count),
      .ecc_report       (ecc_report),
      .ecc_ctl          (ecc_ctl),
      .patrol_interval  (patrol_interval),
      .inject_armed     (inject_armed),
      .inject_table     (inject_table),
      .inject_flip      (inject_flip),
      .inject_used      (inject_used),
      .any_corrected    (any_corrected),
      .any_uncorrectable(any_uncorrectable)
  );

  // Interrupt sources
  always_comb begin
    irq_source = counter_irq;
    irq_source[IRQ_TABLE_DONE] = window_done;
    irq_source[IRQ_ECC_CORRECTED] = any_corrected;
    irq_source[IRQ_ECC_UNCORRECTABLE] = any_uncorrectable;
  end

  // Configuration registers
  assign write_mask = {
    {8{reg_write_strb[3]}}, {8{reg_write_strb[2]}}, {8{reg_write_strb[1]}}, {8{reg_write_strb[0]}}
  };
  assign write_bits = reg_write_data & write_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl             <= '0;
      swap_pulse       <= 1'b0;
      lane_enable      <= '0;
      vlan_required    <= '0;
      max_frame        <= MAX_FRAME_RESET;
      frame_timeout    <= FRAME_TIMEOUT_RESET;
      gap_hold         <= GAP_HOLD_RESET;
      udp_port         <= '0;
      vlan_id          <= '0;
      hash_seed        <= '0;
      time_prescale    <= TIME_PRESCALE_RESET;
      scrub_interval   <= '0;
      publish_interval <= '0;
      irq_enable       <= '0;
    end else begin
      swap_pulse <= 1'b0;
      if (reg_write) begin
        if (is_register(reg_write_addr, REG_CTRL)) begin
          ctrl <= (ctrl & ~write_mask[2:0]) | write_bits[2:0];
          swap_pulse <= write_bits[CTRL_SWAP_START];
        end
        if (is_register(reg_write_addr, REG_LANE_CTRL)) begin
          lane_enable <= (lane_enable & ~write_mask[LANES-1:0]) | write_bits[LANES-1:0];
          vlan_required <= (vlan_required & ~write_mask[LANE_CTRL_VLAN_REQUIRED+:LANES])
              | write_bits[LANE_CTRL_VLAN_REQUIRED+:LANES];
        end
        if (is_register(reg_write_addr, REG_MAX_FRAME)) begin
          max_frame <= (max_frame & ~write_mask[15:0]) | write_bits[15:0];
        end
        if (is_register(reg_write_addr, REG_FRAME_TIMEOUT)) begin
          frame_timeout <= (frame_timeout & ~write_mask[15:0]) | write_bits[15:0];
        end
        if (is_register(reg_write_addr, REG_GAP_HOLD)) begin
          gap_hold <= (gap_hold & ~write_mask[15:0]) | write_bits[15:0];
        end
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (is_register(reg_write_addr, REG_LANE_FILTER + REG_ADDR_W'(4 * lane))) begin
            udp_port[lane] <= (udp_port[lane] & ~write_mask[15:0]) | write_bits[15:0];
            vlan_id[lane] <= (vlan_id[lane] & ~write_mask[LANE_FILTER_VLAN_ID+:12])
                | write_bits[LANE_FILTER_VLAN_ID+:12];
          end
        end
        if (is_register(reg_write_addr, REG_HASH_SEED_LO)) begin
          hash_seed[31:0] <= (hash_seed[31:0] & ~write_mask) | write_bits;
        end
        if (is_register(reg_write_addr, REG_HASH_SEED_HI)) begin
          hash_seed[63:32] <= (hash_seed[63:32] & ~write_mask) | write_bits;
        end
        if (is_register(reg_write_addr, REG_TIME_PRESCALE)) begin
          time_prescale <= (time_prescale & ~write_mask[15:0]) | write_bits[15:0];
        end
        if (is_register(reg_write_addr, REG_SCRUB_INTERVAL)) begin
          scrub_interval <= (scrub_interval & ~write_mask[15:0]) | write_bits[15:0];
        end
        if (is_register(reg_write_addr, REG_PUBLISH_INTERVAL)) begin
          publish_interval <= (publish_interval & ~write_mask[15:0]) | write_bits[15:0];
        end
        if (is_register(reg_write_addr, REG_IRQ_ENABLE)) begin
          irq_enable <= (irq_enable & ~write_mask[IRQ_COUNT-1:0]) | write_bits[IRQ_COUNT-1:0];
        end
      end
    end
  end

  // Interrupt status, an event wins over its clear
  assign irq_clear = (reg_write && is_register(
      reg_write_addr, REG_IRQ_STATUS
  )) ? write_bits[IRQ_COUNT-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_q      <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_source;
      irq_q      <= |(irq_status & irq_enable);
    end
  end

  // Hold irq low from the first cycle of a reset
  assign irq = rst_n && irq_q;

  // Table window
  assign cmd_write  = reg_write && is_register(reg_write_addr, REG_TBL_CMD);
  assign data_write = reg_write && is_range(reg_write_addr, REG_TBL_DATA, TBL_DATA_WORDS);
  assign data_index = DATA_INDEX_W'((reg_write_addr - REG_TBL_DATA) >> 2);

  sng_table_window #(
      .SHADOW_EN(SHADOW_EN)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cmd_write     (cmd_write),
      .data_write    (data_write),
      .data_index    (data_index),
      .write_data    (reg_write_data),
      .write_strb    (reg_write_strb),
      .cmd           (window_cmd),
      .data          (window_data),
      .busy          (window_busy),
      .error         (window_error),
      .ignored       (window_ignored),
      .timeout       (window_timeout),
      .ecc_error     (window_ecc_error),
      .done          (window_done),
      .inject_armed  (inject_armed),
      .inject_table  (inject_table),
      .inject_flip   (inject_flip),
      .inject_used   (inject_used),
      .host_req_valid(host_req_valid),
      .host_req      (host_req),
      .host_req_ready(host_req_ready),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp      (host_rsp),
      .bg_req_valid  (basket_bg.req_valid),
      .bg_req        (basket_bg.req),
      .bg_bank       (basket_bg_bank),
      .bg_req_ready  (basket_bg.req_ready),
      .bg_rsp_valid  (basket_bg.rsp_valid),
      .bg_rsp        (basket_bg.rsp),
      .note_valid    (table_note.cmd_valid),
      .note_cmd      (table_note.cmd),
      .note_busy     (table_note.busy),
      .note_hold     (table_note.hold)
  );

  // Connect the unit ports
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice_ports
    assign lookup_host[slice].req_valid = host_req_valid[HP_LOOKUP+slice];
    assign lookup_host[slice].req = host_req;
    assign host_req_ready[HP_LOOKUP+slice] = lookup_host[slice].req_ready;
    assign host_rsp_valid[HP_LOOKUP+slice] = lookup_host[slice].rsp_valid;
    assign host_rsp[HP_LOOKUP+slice] = lookup_host[slice].rsp;

    assign leg_host[slice].req_valid = host_req_valid[HP_LEG+slice];
    assign leg_host[slice].req = host_req;
    assign host_req_ready[HP_LEG+slice] = leg_host[slice].req_ready;
    assign host_rsp_valid[HP_LEG+slice] = leg_host[slice].rsp_valid;
    assign host_rsp[HP_LEG+slice] = leg_host[slice].rsp;

    assign fanout_host[slice].req_valid = host_req_valid[HP_FANOUT+slice];
    assign fanout_host[slice].req = host_req;
    assign host_req_ready[HP_FANOUT+slice] = fanout_host[slice].req_ready;
    assign host_rsp_valid[HP_FANOUT+slice] = fanout_host[slice].rsp_valid;
    assign host_rsp[HP_FANOUT+slice] = fanout_host[slice].rsp;
  end

  assign resolver_host.req_valid = host_req_valid[HP_RESOLVER];
  assign resolver_host.req = host_req;
  assign host_req_ready[HP_RESOLVER] = resolver_host.req_ready;
  assign host_rsp_valid[HP_RESOLVER] = resolver_host.rsp_valid;
  assign host_rsp[HP_RESOLVER] = resolver_host.rsp;

  assign scrub_host.req_valid = host_req_valid[HP_SCRUB];
  assign scrub_host.req = host_req;
  assign host_req_ready[HP_SCRUB] = scrub_host.req_ready;
  assign host_rsp_valid[HP_SCRUB] = scrub_host.rsp_valid;
  assign host_rsp[HP_SCRUB] = scrub_host.rsp;

  assign tracker_host.req_valid = host_req_valid[HP_TRACKER];
  assign tracker_host.req = host_req;
  assign host_req_ready[HP_TRACKER] = tracker_host.req_ready;
  assign host_rsp_valid[HP_TRACKER] = tracker_host.rsp_valid;
  assign host_rsp[HP_TRACKER] = tracker_host.rsp;

  // Read path
  always_comb begin
    reg_read_data  = '0;
    reg_read_error = 1'b0;
    if (is_register(reg_read_addr, REG_ID)) begin
      reg_read_data = BLOCK_ID;
    end else if (is_register(reg_read_addr, REG_BUILD)) begin
      reg_read_data[BUILD_NAV_PUB] = NAV_PUB_EN;
      reg_read_data[BUILD_SHADOW]  = SHADOW_EN;
    end else if (is_register(reg_read_addr, REG_STATUS)) begin
      reg_read_data[STATUS_INIT_DONE]   = init_done;
      reg_read_data[STATUS_SWAP_ACTIVE] = swap_active;
    end else if (is_register(reg_read_addr, REG_CTRL)) begin
      reg_read_data[2:0] = ctrl;
    end else if (is_register(reg_read_addr, REG_LANE_CTRL)) begin
      reg_read_data[LANES-1:0] = lane_enable;
      reg_read_data[LANE_CTRL_VLAN_REQUIRED+:LANES] = vlan_required;
    end else if (is_register(reg_read_addr, REG_MAX_FRAME)) begin
      reg_read_data[15:0] = max_frame;
    end else if (is_register(reg_read_addr, REG_FRAME_TIMEOUT)) begin
      reg_read_data[15:0] = frame_timeout;
    end else if (is_register(reg_read_addr, REG_GAP_HOLD)) begin
      reg_read_data[15:0] = gap_hold;
    end else if (is_range(reg_read_addr, REG_LANE_FILTER, LANES)) begin
      reg_read_data[15:0] = udp_port[reg_read_addr[3:2]];
      reg_read_data[LANE_FILTER_VLAN_ID+:12] = vlan_id[reg_read_addr[3:2]];
    end else if (is_register(reg_read_addr, REG_HASH_SEED_LO)) begin
      reg_read_data = hash_seed[31:0];
    end else if (is_register(reg_read_addr, REG_HASH_SEED_HI)) begin
      reg_read_data = hash_seed[63:32];
    end else if (is_register(reg_read_addr, REG_TIME_PRESCALE)) begin
      reg_read_data[15:0] = time_prescale;
    end else if (is_register(reg_read_addr, REG_SCRUB_INTERVAL)) begin
      reg_read_data[15:0] = scrub_interval;
    end else if (is_register(reg_read_addr, REG_PUBLISH_INTERVAL)) begin
      reg_read_data[15:0] = publish_interval;
    end else if (is_register(reg_read_addr, REG_SCRUB_STATUS)) begin
      reg_read_data[SCRUB_STATUS_BASKET+:BASKET_W] = scrub_status.basket;
      reg_read_data[SCRUB_STATUS_PASS_OPEN]        = scrub_status.pass_open;
      reg_read_data[SCRUB_STATUS_SWAPPING]         = scrub_status.swapping;
    end else if (is_register(reg_read_addr, REG_IRQ_STATUS)) begin
      reg_read_data[IRQ_COUNT-1:0] = irq_status;
    end else if (is_register(reg_read_addr, REG_IRQ_ENABLE)) begin
      reg_read_data[IRQ_COUNT-1:0] = irq_enable;
    end else if (is_register(reg_read_addr, REG_IRQ_PENDING)) begin
      reg_read_data[IRQ_COUNT-1:0] = irq_status & irq_enable;
    end else if (is_register(reg_read_addr, REG_TBL_CMD)) begin
      reg_read_data = window_cmd;
    end else if (is_register(reg_read_addr, REG_TBL_STATUS)) begin
      reg_read_data[TBL_STATUS_BUSY] = window_busy;
      reg_read_data[TBL_STATUS_ERROR] = window_error;
      reg_read_data[TBL_STATUS_IGNORED] = window_ignored;
      reg_read_data[TBL_STATUS_TIMEOUT] = window_timeout;
      reg_read_data[TBL_STATUS_ECC_ERROR] = window_ecc_error;
    end else if (is_range(reg_read_addr, REG_TBL_DATA, TBL_DATA_WORDS)) begin
      for (int unsigned word = 0; word < TBL_DATA_WORDS; word++) begin
        if (is_register(reg_read_addr, REG_TBL_DATA + REG_ADDR_W'(4 * word))) begin
          reg_read_data = window_data[word*REG_DATA_W+:REG_DATA_W];
        end
      end
    end else if (ecc_access.read_hit) begin
      reg_read_data = ecc_access.read_data;
    end else if (counter_access.read_hit) begin
      reg_read_data = counter_access.read_data;
    end else if (!is_register(reg_read_addr, REG_COUNTER_CLEAR)) begin
      reg_read_error = 1'b1;
    end
  end

  // Static configuration
  always_comb begin
    cfg = '0;
    cfg.lane_enable = lane_enable;
    cfg.vlan_required = vlan_required;
    cfg.vlan_id = vlan_id;
    cfg.udp_port = udp_port;
    cfg.max_frame_bytes = max_frame;
    cfg.frame_timeout = frame_timeout;
    cfg.gap_hold = gap_hold;
    cfg.hash_seed = hash_seed;
    cfg.time_prescale = time_prescale;
    cfg.trigger_enable = ctrl[CTRL_TRIGGER_ENABLE];
    cfg.swap_start = swap_pulse && SHADOW_EN;
    cfg.scrub_enable = ctrl[CTRL_SCRUB_ENABLE];
    cfg.scrub_interval = scrub_interval;
    cfg.publish_enable = ctrl[CTRL_PUBLISH_ENABLE] && NAV_PUB_EN;
    cfg.publish_interval = publish_interval;
    cfg.patrol_interval = patrol_interval;
  end

endmodule
