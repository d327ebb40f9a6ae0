// Scrubber testbench harness

module sng_scrub_harness
  import sng_pkg::*;
#(
    parameter bit          SHADOW_EN    = 1'b1,
    parameter int unsigned EPOCH_PERIOD = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               scrub_enable,
    input  logic [                 15:0]       scrub_interval,
    input  logic                               swap_start,
    input  logic [           EPOCHS-1:0]       ext_busy,
    output logic [          EPOCH_W-1:0]       epoch,
    output logic [           EPOCHS-1:0]       drained,
    input  logic                               upd_valid,
    input  logic [     $bits(upd_t)-1:0]       upd_data,
    output logic                               upd_ready,
    input  logic                               bg_req_valid,
    input  logic [  $bits(bg_req_t)-1:0]       bg_req_data,
    input  logic [           BANK_W-1:0]       bg_bank,
    output logic                               bg_req_ready,
    output logic                               bg_rsp_valid,
    output logic [  $bits(bg_rsp_t)-1:0]       bg_rsp_data,
    input  logic                               host_req_valid,
    input  logic [$bits(host_req_t)-1:0]       host_req_data,
    output logic                               host_req_ready,
    output logic                               host_rsp_valid,
    output logic [$bits(host_rsp_t)-1:0]       host_rsp_data,
    input  logic                               leg_wr_valid,
    input  logic [          SLICE_W-1:0]       leg_wr_slice,
    input  logic [            LEG_W-1:0]       leg_wr_leg,
    input  logic [$bits(leg_view_t)-1:0]       leg_wr_data,
    input  logic                               leg_stall,
    input  logic                               fix_hold,
    input  logic [         BASKET_W-1:0]       fix_hold_basket,
    output logic                               fix_valid,
    output logic [         BASKET_W-1:0]       fix_basket,
    output logic [          BASKETS-1:0]       set_sel,
    output logic                               swap_active,
    output logic [   EV_SCRUB_COUNT-1:0]       events,
    output logic [   EV_SCRUB_COUNT-1:0][31:0] event_count,
    output logic                               scrub_idle,
    output logic                               shadow_built,
    output logic                               init_done
);

  localparam int unsigned LEG_LATENCY = 3;

  typedef slot_state_e [SLOTS-1:0] slot_states_t;

  cfg_t cfg;
  upd_t upd;

  assign upd = upd_t'(upd_data);

  always_comb begin
    cfg                = '0;
    cfg.scrub_enable   = scrub_enable;
    cfg.scrub_interval = scrub_interval;
    cfg.swap_start     = swap_start;
  end

  // Frame controller stand-in: epochs advance on a fixed period when the next one is empty
  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [  BANKS-1:0][EPOCHS-1:0] bank_busy;
  logic [ EPOCHS-1:0]             busy_any;
  logic [       15:0]             epoch_timer_q;
  logic [EPOCH_W-1:0]             next_epoch;

  always_comb begin
    busy_any = ext_busy;
    for (int bank = 0; bank < BANKS; bank++) begin
      busy_any = busy_any | bank_busy[bank];
    end
    if (upd_valid) begin
      busy_any[upd.order.epoch] = 1'b1;
    end
    for (int index = 0; index < EPOCHS; index++) begin
      drained[index] = (EPOCH_W'(index) != epoch) && !busy_any[index];
    end
  end

  assign next_epoch = epoch + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch         <= '0;
      epoch_timer_q <= '0;
    end else if (epoch_timer_q >= 16'(EPOCH_PERIOD - 1) && !busy_any[next_epoch]) begin
      epoch         <= next_epoch;
      epoch_timer_q <= '0;
    end else if (epoch_timer_q < 16'(EPOCH_PERIOD - 1)) begin
      epoch_timer_q <= epoch_timer_q + 1'b1;
    end
  end

  assign ctl.slot_state   = slot_states_t'('0);
  assign ctl.slot_release = '0;
  assign ctl.epoch        = epoch;
  assign ctl.drained      = drained;
  assign ctl.inhibit      = 1'b0;
  assign ctl.gap_sweep    = 1'b0;
  assign ctl.sweep_token  = '0;

  // Interfaces
  sng_stream_if #(
      .T(upd_t)
  ) upd_in[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(fix_t)
  ) fix[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(fix_t)
  ) fix_bank[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(eval_t)
  ) eval_out[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bg_host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bg_regs[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bg_scrub[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bg_nav[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_bg_if bg_to_bank[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_leg_read_if leg[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_wset_if wset (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_host_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Test port for background requests, steered to one bank
  assign bg_host.req_valid = bg_req_valid;
  assign bg_host.req       = bg_req_t'(bg_req_data);
  assign bg_req_ready      = bg_host.req_ready;
  assign bg_rsp_valid      = bg_host.rsp_valid;
  assign bg_rsp_data       = bg_host.rsp;

  sng_bg_split u_split (
      .clk     (clk),
      .rst_n   (rst_n),
      .host    (bg_host),
      .bank_sel(bg_bank),
      .bank    (bg_regs)
  );

  // Banks behind their background arbiters
  logic [BANKS-1:0] bank_init;
  logic [BANKS-1:0] upd_ready_bank;
  logic [BANKS-1:0] fix_seen;
  fix_t [BANKS-1:0] fix_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign upd_in[bank].valid = upd_valid && (basket_bank(upd.basket) == BANK_W'(bank));
    assign upd_in[bank].data = upd;
    assign upd_ready_bank[bank] = upd_in[bank].ready;
    assign eval_out[bank].ready = 1'b1;
    assign bg_nav[bank].req_valid = 1'b0;
    assign bg_nav[bank].req = '0;
    assign bank_busy[bank] = drain[bank].busy;

    // Hold back the correction of one basket on request, to let walks reach it first
    logic held;

    assign held                 = fix_hold && (fix[bank].data.basket == fix_hold_basket);
    assign fix_bank[bank].valid = fix[bank].valid && !held;
    assign fix_bank[bank].data  = fix[bank].data;
    assign fix[bank].ready      = fix_bank[bank].ready && !held;
    assign fix_seen[bank]       = fix[bank].valid;
    assign fix_data[bank]       = fix[bank].data;

    sng_bg_arb u_arb (
        .clk  (clk),
        .rst_n(rst_n),
        .regs (bg_regs[bank]),
        .scrub(bg_scrub[bank]),
        .nav  (bg_nav[bank]),
        .bank (bg_to_bank[bank])
    );

    sng_accum_bank #(
        .BANK(bank)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .ctl      (ctl),
        .upd_in   (upd_in[bank]),
        .fix_in   (fix_bank[bank]),
        .bg       (bg_to_bank[bank]),
        .eval_out (eval_out[bank]),
        .drain    (drain[bank]),
        .init_done(bank_init[bank])
    );
  end

  assign upd_ready = upd_ready_bank[basket_bank(upd.basket)];

  // Committed legs with a fixed read latency and optional stalls
  leg_view_t              leg_mem    [SLICES][LEGS_PER_SLICE];
  logic      [      15:0] lfsr_q;
  logic      [SLICES-1:0] read_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= 16'hace1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  always_ff @(posedge clk) begin
    if (leg_wr_valid) begin
      leg_mem[leg_wr_slice][leg_wr_leg] <= leg_view_t'(leg_wr_data);
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic      [LEG_LATENCY-1:0] stage_valid_q;
    logic      [      LEG_W-1:0] leg_q;
    leg_view_t                   view_q        [LEG_LATENCY-1];

    assign read_ready[slice] = rst_n && (!leg_stall || lfsr_q[3*slice+1]);
    assign leg[slice].req_ready = read_ready[slice];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid_q <= '0;
      end else begin
        stage_valid_q <= {
          stage_valid_q[LEG_LATENCY-2:0], leg[slice].req_valid && read_ready[slice]
        };
      end
    end

    always_ff @(posedge clk) begin
      leg_q     <= leg[slice].req_leg;
      view_q[0] <= leg_mem[slice][leg_q];
      view_q[1] <= view_q[0];
    end

    assign leg[slice].rsp_valid = stage_valid_q[LEG_LATENCY-1];
    assign leg[slice].rsp       = view_q[LEG_LATENCY-2];
  end

  // Host table port
  assign host.req_valid = host_req_valid;
  assign host.req       = host_req_t'(host_req_data);
  assign host_req_ready = host.req_ready;
  assign host_rsp_valid = host.rsp_valid;
  assign host_rsp_data  = host.rsp;

  logic scrub_init;

  sng_scrubber #(
      .SHADOW_EN(SHADOW_EN)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl),
      .bg       (bg_scrub),
      .fix_out  (fix),
      .leg      (leg),
      .wset     (wset),
      .host     (host),
      .events   (events),
      .init_done(scrub_init)
  );

  // Show which correction is waiting, and whether the scrubber rests between baskets
  always_comb begin
    fix_valid  = 1'b0;
    fix_basket = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (fix_seen[bank]) begin
        fix_valid  = 1'b1;
        fix_basket = fix_data[bank].basket;
      end
    end
  end

  // The rest state is the first of the scrubber's states
  assign scrub_idle   = u_scrub.state_q == '0;
  assign shadow_built = SHADOW_EN;
  assign set_sel      = wset.set_sel;
  assign swap_active  = wset.swap_active;
  assign init_done    = scrub_init && (&bank_init);

  // Count the scrubber's events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count <= '0;
    end else begin
      for (int index = 0; index < EV_SCRUB_COUNT; index++) begin
        event_count[index] <= event_count[index] + 32'(events[index]);
      end
    end
  end

endmodule
