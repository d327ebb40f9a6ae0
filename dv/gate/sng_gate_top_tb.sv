// Reset check of the full netlist

`timescale 1ns / 1ps

module sng_gate_top_tb;
  import sng_pkg::*;

  localparam real CLOCK_NS = 3.125;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_LIMIT = 40000;
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned CONTROL_W = 12;

  logic                                         clk = 1'b0;
  logic                                         rst_n;

  // Market-data lanes
  logic        [    LANES-1:0][     AXIS_W-1:0] lane_tdata;
  logic        [    LANES-1:0][AXIS_KEEP_W-1:0] lane_tkeep;
  logic        [    LANES-1:0]                  lane_tlast;
  logic        [    LANES-1:0]                  lane_tuser;
  logic        [    LANES-1:0]                  lane_tvalid;
  logic        [    LANES-1:0]                  lane_tready;

  // Host registers
  logic        [         15:0]                  awaddr;
  logic        [          2:0]                  awprot;
  logic                                         awvalid;
  logic                                         awready;
  logic        [         31:0]                  wdata;
  logic        [          3:0]                  wstrb;
  logic                                         wvalid;
  logic                                         wready;
  logic        [          1:0]                  bresp;
  logic                                         bvalid;
  logic                                         bready;
  logic        [         15:0]                  araddr;
  logic        [          2:0]                  arprot;
  logic                                         arvalid;
  logic                                         arready;
  logic        [         31:0]                  rdata;
  logic        [          1:0]                  rresp;
  logic                                         rvalid;
  logic                                         rready;

  // Output streams
  logic        [   TRIG_W-1:0]                  trig_tdata;
  logic                                         trig_tvalid;
  logic                                         trig_tready;
  logic        [    NAV_W-1:0]                  nav_tdata;
  logic                                         nav_tvalid;
  logic                                         nav_tready;
  logic                                         irq;

  logic        [CONTROL_W-1:0]                  control;
  int unsigned                                  cycle;

  sng_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_axis_tdata (lane_tdata[0]),
      .s0_axis_tkeep (lane_tkeep[0]),
      .s0_axis_tlast (lane_tlast[0]),
      .s0_axis_tuser (lane_tuser[0]),
      .s0_axis_tvalid(lane_tvalid[0]),
      .s0_axis_tready(lane_tready[0]),
      .s1_axis_tdata (lane_tdata[1]),
      .s1_axis_tkeep (lane_tkeep[1]),
      .s1_axis_tlast (lane_tlast[1]),
      .s1_axis_tuser (lane_tuser[1]),
      .s1_axis_tvalid(lane_tvalid[1]),
      .s1_axis_tready(lane_tready[1]),
      .s2_axis_tdata (lane_tdata[2]),
      .s2_axis_tkeep (lane_tkeep[2]),
      .s2_axis_tlast (lane_tlast[2]),
      .s2_axis_tuser (lane_tuser[2]),
      .s2_axis_tvalid(lane_tvalid[2]),
      .s2_axis_tready(lane_tready[2]),
      .s3_axis_tdata (lane_tdata[3]),
      .s3_axis_tkeep (lane_tkeep[3]),
      .s3_axis_tlast (lane_tlast[3]),
      .s3_axis_tuser (lane_tuser[3]),
      .s3_axis_tvalid(lane_tvalid[3]),
      .s3_axis_tready(lane_tready[3]),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (awprot),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (arprot),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .m_trig_tdata  (trig_tdata),
      .m_trig_tvalid (trig_tvalid),
      .m_trig_tready (trig_tready),
      .m_nav_tdata   (nav_tdata),
      .m_nav_tvalid  (nav_tvalid),
      .m_nav_tready  (nav_tready),
      .irq           (irq)
  );

  always #(CLOCK_NS / 2) clk = ~clk;

  assign control = {
    lane_tready, awready, wready, arready, bvalid, rvalid, trig_tvalid, nav_tvalid, irq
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
    lane_tvalid = '0;
    lane_tdata = 'x;
    lane_tkeep = 'x;
    lane_tlast = 'x;
    lane_tuser = 'x;
    awvalid = 1'b0;
    awaddr = 'x;
    awprot = 'x;
    wvalid = 1'b0;
    wdata = 'x;
    wstrb = 'x;
    bready = 1'b1;
    arvalid = 1'b0;
    araddr = 'x;
    arprot = 'x;
    rready = 1'b1;
    trig_tready = 1'b1;
    nav_tready = 1'b1;

    $display("gate reset: %0d cycles of reset from an unknown state", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle == 0) begin
        $display("gate reset: control outputs after the first edge %b", control);
      end
    end
    #(CLOCK_NS / 4) check_control("at the end of reset");

    // Release reset and wait for the lanes to open, which ends the init sweep
    rst_n = 1'b1;
    $display("gate reset: reset released, watching the control outputs");
    for (cycle = 0; cycle < INIT_LIMIT && lane_tready !== '1; cycle++) begin
      @(posedge clk);
      #(CLOCK_NS / 4) check_control("during the init sweep");
      if (cycle % 1000 == 0) begin
        $display("gate reset: cycle %0d, control outputs %b", cycle, control);
      end
    end
    if (lane_tready !== '1) begin
      $error("gate reset: lanes still closed after %0d cycles", INIT_LIMIT);
      $finish;
    end
    $display("gate reset: lanes open after %0d cycles", cycle);

    for (int settle = 0; settle < SETTLE_CYCLES; settle++) begin
      @(posedge clk);
      #(CLOCK_NS / 4) check_control("after init");
    end
    $display("gate reset: PASS, every control output known");
    $finish;
  end

endmodule
