// Basket scrubber and weight swap

module sng_scrubber
  import sng_pkg::*;
  import sng_scrub_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Only the scrub and swap fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                           cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           sng_ctl_if.unit                                 ctl,
           sng_fix_if.scrubber                             fix      [ BANKS],
           sng_leg_read_if.host                            leg      [SLICES],
           sng_wset_if.ctl                                 wset,
           sng_host_if.unit                                host,
           sng_table_note_if.scrubber                      note,
           sng_ecc_if.unit                                 ecc,
    output logic                      [EV_SCRUB_COUNT-1:0] events,
    output scrub_status_t                                  status,
    output logic                                           init_done
);

  sng_scrub_read_if read (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_scrub_patrol_if patrol (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_scrub_swap_if swap (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_scrub_dot_if dot (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep the lists and basket words, patrol them and answer the host
  sng_scrub_tables #(
      .SHADOW_EN(SHADOW_EN)
  ) u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .host     (host),
      .ecc      (ecc),
      .read     (read),
      .patrol   (patrol),
      .init_done(init_done)
  );

  sng_scrub_patrol #(
      .SHADOW_EN(SHADOW_EN)
  ) u_patrol (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .interval (cfg.patrol_interval),
      .patrol   (patrol)
  );

  // Run the passes and the weight swap
  logic              pass_open;
  logic [PASS_W-1:0] pass;

  sng_scrub_sequencer u_sequencer (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .scrub_enable  (cfg.scrub_enable),
      .scrub_interval(cfg.scrub_interval),
      .ctl           (ctl),
      .fix           (fix),
      .note          (note),
      .read          (read),
      .dot           (dot),
      .swap          (swap),
      .pass_open     (pass_open),
      .pass          (pass),
      .events        (events)
  );

  sng_scrub_swap #(
      .SHADOW_EN(SHADOW_EN)
  ) u_swap (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .swap_start(cfg.swap_start),
      .swap      (swap),
      .wset      (wset)
  );

  // Delay slot releases past the leg pipeline's read answer, so that a released slot's count drops only the reads
  // of its earlier use. A read held for a corrected leg word answers up to 5 cycles after it is taken.
  localparam int unsigned RELEASE_DELAY = 6;

  logic [RELEASE_DELAY-1:0][SLOTS-1:0] release_q;
  logic [        SLOTS-1:0]            slot_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[RELEASE_DELAY-2:0], ctl.slot_release};
    end
  end

  assign slot_clear = release_q[RELEASE_DELAY-1];

  // Recompute the basket
  logic      [SLICES-1:0] leg_req_valid;
  logic      [ LEG_W-1:0] leg_req_leg;
  logic      [SLICES-1:0] leg_req_ready;
  logic      [SLICES-1:0] leg_rsp_valid;
  leg_view_t [SLICES-1:0] leg_rsp;

  sng_scrub_dot u_dot (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (dot.start),
      .stop         (dot.stop),
      .first        (dot.word.first),
      .count        (dot.word.count),
      .cash         (dot.word.cash),
      .list_rd_valid(read.list_valid),
      .list_rd_addr (read.list_addr),
      .list_rd_grant(read.list_grant),
      .list_rd_data (read.list_data),
      .list_rd_bad  (read.list_bad),
      .leg_req_valid(leg_req_valid),
      .leg_req_leg  (leg_req_leg),
      .leg_req_ready(leg_req_ready),
      .leg_rsp_valid(leg_rsp_valid),
      .leg_rsp      (leg_rsp),
      .slot_clear   (slot_clear),
      .done         (dot.done),
      .order_error  (dot.order_error),
      .entry_error  (dot.entry_error),
      .leg_error    (dot.leg_error),
      .fx_error     (dot.fx_error),
      .result       (dot.result)
  );

  // Read the legs through the slices' pipelines while the pass is open
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign leg[slice].pass_open = pass_open;
    assign leg[slice].pass      = pass;
    assign leg[slice].req_valid = leg_req_valid[slice];
    assign leg[slice].req_leg   = leg_req_leg;
    assign leg_req_ready[slice] = leg[slice].req_ready;
    assign leg_rsp_valid[slice] = leg[slice].rsp_valid;
    assign leg_rsp[slice]       = leg[slice].rsp;
  end

  assign status = '{basket: read.basket, pass_open: pass_open, swapping: SHADOW_EN && swap.active};

endmodule
