// Reset check of the fan-out netlist

`timescale 1ns / 1ps

module sng_gate_reset_tb;

  localparam real CLOCK_NS = 3.125;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_LIMIT = 20000;
  localparam int unsigned SETTLE_CYCLES = 64;

  logic                 clk = 1'b0;
  logic                 rst_n;

  // Inputs of the unit
  logic                 walk_in_valid;
  logic        [ 207:0] walk_in_data;
  logic        [   1:0] upd_out_ready;
  logic        [  15:0] ctl_slot_state;
  logic        [   7:0] ctl_slot_release;
  logic        [   1:0] ctl_epoch;
  logic        [   3:0] ctl_drained;
  logic                 ctl_inhibit;
  logic                 ctl_gap_sweep;
  logic        [   1:0] ctl_sweep_token;
  logic                 host_req_valid;
  logic        [ 213:0] host_req;
  logic        [1023:0] wset_set_sel;
  logic                 wset_swap_active;

  // Outputs of the unit
  logic                 walk_in_ready;
  logic        [   1:0] upd_out_valid;
  logic        [ 511:0] upd_out_data;
  logic                 init_done;
  logic                 host_req_ready;
  logic                 host_rsp_valid;
  logic        [ 192:0] host_rsp;
  logic        [   3:0] drain_busy;
  logic                 drain_inhibit_valid;
  logic        [   1:0] drain_inhibit_epoch;
  logic                 drain_sweep_done;
  logic        [   1:0] drain_sweep_token;

  logic        [  10:0] control;
  int unsigned          cycle;

  sng_fanout_flat dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .walk_in_valid        (walk_in_valid),
      .walk_in_data         (walk_in_data),
      .walk_in_ready        (walk_in_ready),
      .upd_out_valid        (upd_out_valid),
      .upd_out_data         (upd_out_data),
      .upd_out_ready        (upd_out_ready),
      .init_done            (init_done),
      .\ctl.slot_state      (ctl_slot_state),
      .\ctl.slot_release    (ctl_slot_release),
      .\ctl.epoch           (ctl_epoch),
      .\ctl.drained         (ctl_drained),
      .\ctl.inhibit         (ctl_inhibit),
      .\ctl.gap_sweep       (ctl_gap_sweep),
      .\ctl.sweep_token     (ctl_sweep_token),
      .\host.req_valid      (host_req_valid),
      .\host.req            (host_req),
      .\host.req_ready      (host_req_ready),
      .\host.rsp_valid      (host_rsp_valid),
      .\host.rsp            (host_rsp),
      .\wset.set_sel        (wset_set_sel),
      .\wset.swap_active    (wset_swap_active),
      .\drain.busy          (drain_busy),
      .\drain.inhibit_valid (drain_inhibit_valid),
      .\drain.inhibit_epoch (drain_inhibit_epoch),
      .\drain.sweep_done    (drain_sweep_done),
      .\drain.sweep_token   (drain_sweep_token)
  );

  always #(CLOCK_NS / 2) clk = ~clk;

  assign control = {
    walk_in_ready,
    upd_out_valid,
    init_done,
    host_req_ready,
    host_rsp_valid,
    drain_busy,
    drain_inhibit_valid,
    drain_sweep_done
  };

  // Check the control outputs just before a rising edge
  task automatic check_control(input string phase);
    if ($isunknown(control)) begin
      $error("gate reset: unknown control output %b %s, cycle %0d", control, phase, cycle);
      $finish;
    end
  endtask

  initial begin
    // Hold every input idle, with data unknown while no valid is asserted
    rst_n = 1'b0;
    walk_in_valid = 1'b0;
    walk_in_data = 'x;
    upd_out_ready = '1;
    ctl_slot_state = '0;
    ctl_slot_release = '0;
    ctl_epoch = '0;
    ctl_drained = '1;
    ctl_inhibit = 1'b0;
    ctl_gap_sweep = 1'b0;
    ctl_sweep_token = '0;
    host_req_valid = 1'b0;
    host_req = 'x;
    wset_set_sel = '0;
    wset_swap_active = 1'b0;

    $display("gate reset: %0d cycles of reset from an unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle == 0) begin
        $display("gate reset: control outputs after the first edge %b", control);
      end
    end
    #(CLOCK_NS / 4) check_control("at the end of reset");

    // Release reset and watch the init sweep
    rst_n = 1'b1;
    $display("gate reset: reset released, watching the control outputs");
    for (cycle = 0; cycle < INIT_LIMIT && init_done !== 1'b1; cycle++) begin
      @(posedge clk);
      #(CLOCK_NS / 4) check_control("during the init sweep");
      if (cycle % 1000 == 0) begin
        $display("gate reset: cycle %0d, control outputs %b", cycle, control);
      end
    end
    if (init_done !== 1'b1) begin
      $error("gate reset: no init_done within %0d cycles", INIT_LIMIT);
      $finish;
    end
    $display("gate reset: init_done after %0d cycles", cycle);

    for (int settle = 0; settle < SETTLE_CYCLES; settle++) begin
      @(posedge clk);
      #(CLOCK_NS / 4) check_control("after init_done");
    end
    $display("gate reset: PASS, every control output known");
    $finish;
  end

endmodule
