// Scrubber testbench harness

module sng_scrub_harness
  import sng_pkg::*;
  import sng_scrub_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    scrub_enable,
    input  logic [                     15:0]                        scrub_interval,
    input  logic                                                    swap_start,
    input  logic [                     15:0]                        patrol_interval,
    input  logic [                SLOTS-1:0]                        slot_release,
    input  logic [              EPOCH_W-1:0]                        epoch,
    input  logic [               EPOCHS-1:0]                        drained,
    input  logic                                                    host_req_valid,
    input  logic [    $bits(host_req_t)-1:0]                        host_req_data,
    output logic                                                    host_req_ready,
    output logic                                                    host_rsp_valid,
    output logic [    $bits(host_rsp_t)-1:0]                        host_rsp_data,
    input  logic                                                    note_cmd_valid,
    input  logic [    $bits(host_req_t)-1:0]                        note_cmd_data,
    input  logic                                                    note_busy,
    output logic                                                    note_hold,
    output logic [                BANKS-1:0]                        fix_req_valid,
    output logic [         $bits(fix_t)-1:0]                        fix_req_data,
    input  logic [                BANKS-1:0]                        fix_req_ready,
    input  logic [                BANKS-1:0]                        fix_done_valid,
    input  logic [    $bits(fix_done_t)-1:0]                        fix_done_data,
    output logic                                                    pass_open,
    output logic [               PASS_W-1:0]                        pass_number,
    output logic [               SLICES-1:0]                        leg_req_valid,
    output logic [                LEG_W-1:0]                        leg_req_leg,
    input  logic [               SLICES-1:0]                        leg_req_ready,
    input  logic [               SLICES-1:0]                        leg_rsp_valid,
    input  logic [               SLICES-1:0][$bits(leg_view_t)-1:0] leg_rsp_data,
    output logic [              BASKETS-1:0]                        set_sel,
    output logic                                                    swap_active,
    output logic [       EV_SCRUB_COUNT-1:0]                        events,
    output logic [       EV_SCRUB_COUNT-1:0][                 31:0] event_count,
    output logic [$bits(scrub_status_t)-1:0]                        status,
    output logic                                                    scrub_idle,
    output logic                                                    shadow_built,
    output logic [              ECC_REPORTS-1:0][$bits(ecc_report_t)-1:0] ecc_report,
    output logic                                                    init_done
);

  typedef slot_state_e [SLOTS-1:0] slot_states_t;

  cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.scrub_enable   = scrub_enable;
    cfg.scrub_interval = scrub_interval;
    cfg.swap_start     = swap_start;
    cfg.patrol_interval = patrol_interval;
  end

  // Drain epochs and slot releases come from the test
  sng_ctl_if ctl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ctl.slot_state   = slot_states_t'('0);
  assign ctl.slot_release = slot_release;
  assign ctl.epoch        = epoch;
  assign ctl.drained      = drained;
  assign ctl.inhibit      = 1'b0;
  assign ctl.gap_sweep    = 1'b0;
  assign ctl.sweep_token  = '0;

  // Interfaces
  sng_fix_if fix[BANKS] (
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
  sng_table_note_if note (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Bank fix ports, answered by the test's capture-row model
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign fix_req_valid[bank]  = fix[bank].req_valid;
    assign fix[bank].req_ready  = fix_req_ready[bank];
    assign fix[bank].done_valid = fix_done_valid[bank];
    assign fix[bank].done       = fix_done_t'(fix_done_data);
  end

  // The request word is the same on every bank
  assign fix_req_data = fix[0].req;

  // Slice read ports, answered by the test's leg model
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign leg_req_valid[slice] = leg[slice].req_valid;
    assign leg[slice].req_ready = leg_req_ready[slice];
    assign leg[slice].rsp_valid = leg_rsp_valid[slice];
    assign leg[slice].rsp       = leg_view_t'(leg_rsp_data[slice]);
  end

  assign leg_req_leg    = leg[0].req_leg;
  assign pass_open      = leg[0].pass_open;
  assign pass_number    = leg[0].pass;

  // Host table port and table notes
  assign host.req_valid = host_req_valid;
  assign host.req       = host_req_t'(host_req_data);
  assign host_req_ready = host.req_ready;
  assign host_rsp_valid = host.rsp_valid;
  assign host_rsp_data  = host.rsp;

  assign note.cmd_valid = note_cmd_valid;
  assign note.cmd       = host_req_t'(note_cmd_data);
  assign note.busy      = note_busy;
  assign note_hold      = note.hold;

  scrub_status_t scrub_status;

  sng_ecc_if ecc (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_scrubber #(
      .SHADOW_EN(SHADOW_EN)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl),
      .fix      (fix),
      .leg      (leg),
      .wset     (wset),
      .host     (host),
      .note     (note),
      .ecc      (ecc),
      .events   (events),
      .status   (scrub_status),
      .init_done(init_done)
  );

  // The rest state is the first of the scrubber's states
  assign scrub_idle   = u_scrub.u_sequencer.state_q == '0;
  assign shadow_built = SHADOW_EN;
  assign set_sel      = wset.set_sel;
  assign swap_active  = wset.swap_active;
  assign status       = scrub_status;
  assign ecc_report   = ecc.report;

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
