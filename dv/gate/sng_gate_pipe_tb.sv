// Pipe-driven bench of the full netlist

`timescale 1ns / 1ps

module sng_gate_pipe_tb;
  import sng_pkg::*;

  localparam real CLOCK_NS = 3.125;
  localparam int unsigned BEATS_MAX = 128;
  localparam int unsigned WAIT_LIMIT = 10000;
  localparam int unsigned CONTROL_W = 12;

  logic                                           clk = 1'b0;
  logic                                           rst_n;

  // Market-data lanes
  logic        [      LANES-1:0][     AXIS_W-1:0] lane_tdata;
  logic        [      LANES-1:0][AXIS_KEEP_W-1:0] lane_tkeep;
  logic        [      LANES-1:0]                  lane_tlast;
  logic        [      LANES-1:0]                  lane_tuser;
  logic        [      LANES-1:0]                  lane_tvalid;
  logic        [      LANES-1:0]                  lane_tready;

  // Host registers
  logic        [           15:0]                  awaddr;
  logic        [            2:0]                  awprot;
  logic                                           awvalid;
  logic                                           awready;
  logic        [           31:0]                  wdata;
  logic        [            3:0]                  wstrb;
  logic                                           wvalid;
  logic                                           wready;
  logic        [            1:0]                  bresp;
  logic                                           bvalid;
  logic                                           bready;
  logic        [           15:0]                  araddr;
  logic        [            2:0]                  arprot;
  logic                                           arvalid;
  logic                                           arready;
  logic        [           31:0]                  rdata;
  logic        [            1:0]                  rresp;
  logic                                           rvalid;
  logic                                           rready;

  // Output streams
  logic        [     TRIG_W-1:0]                  trig_tdata;
  logic                                           trig_tvalid;
  logic                                           trig_tready;
  logic        [      NAV_W-1:0]                  nav_tdata;
  logic                                           nav_tvalid;
  logic                                           nav_tready;
  logic                                           irq;

  logic        [  CONTROL_W-1:0]                  control;
  int unsigned                                    cycle = 0;
  logic                                           running = 1'b0;
  int                                             commands;
  int                                             results;

  // Frame beats of one send, per lane
  logic        [     AXIS_W-1:0]                  beat_data      [LANES] [BEATS_MAX];
  logic        [AXIS_KEEP_W-1:0]                  beat_keep      [LANES] [BEATS_MAX];
  logic                                           beat_last      [LANES] [BEATS_MAX];
  logic                                           beat_user      [LANES] [BEATS_MAX];
  int unsigned                                    beat_count     [LANES];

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

  always @(posedge clk) cycle <= cycle + 1;

  assign control = {
    lane_tready, awready, wready, arready, bvalid, rvalid, trig_tvalid, nav_tvalid, irq
  };

  // The bench drives and samples at the falling edge, so a handshake seen there completes at the
  // next rising edge, which is numbered cycle + 1.

  // Report output beats and unknown control outputs
  always @(negedge clk) begin
    if (running) begin
      if ($isunknown(control)) begin
        $fwrite(results, "U %0d %b\n", cycle, control);
      end
      if (trig_tvalid === 1'b1 && trig_tready) begin
        $fwrite(results, "T %0d %h\n", cycle + 1, trig_tdata);
      end
      if (nav_tvalid === 1'b1 && nav_tready) begin
        $fwrite(results, "N %0d %h\n", cycle + 1, nav_tdata);
      end
    end
  end

  task automatic give_up(input string what);
    $fwrite(results, "Q %0d %s\n", cycle, what);
    $fflush(results);
    $display("gate pipe: %s at cycle %0d", what, cycle);
    $finish;
  endtask

  task automatic host_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe);
    logic address_taken;
    logic data_taken;
    int unsigned waited;

    awaddr  = address;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = strobe;
    wvalid  = 1'b1;
    for (waited = 0; awvalid || wvalid; waited++) begin
      if (waited == WAIT_LIMIT) give_up("no write address or data ready");
      address_taken = awvalid && awready;
      data_taken = wvalid && wready;
      @(negedge clk);
      if (address_taken) awvalid = 1'b0;
      if (data_taken) wvalid = 1'b0;
    end

    for (waited = 0; bvalid !== 1'b1; waited++) begin
      if (waited == WAIT_LIMIT) give_up("no write response");
      @(negedge clk);
    end
    $fwrite(results, "W %0d %0d\n", cycle + 1, bresp);
    @(negedge clk);
  endtask

  task automatic host_read(input logic [15:0] address);
    logic address_taken;
    int unsigned waited;

    araddr  = address;
    arvalid = 1'b1;
    for (waited = 0; arvalid; waited++) begin
      if (waited == WAIT_LIMIT) give_up("no read address ready");
      address_taken = arready === 1'b1;
      @(negedge clk);
      if (address_taken) arvalid = 1'b0;
    end

    for (waited = 0; rvalid !== 1'b1; waited++) begin
      if (waited == WAIT_LIMIT) give_up("no read data");
      @(negedge clk);
    end
    $fwrite(results, "R %0d %h %0d\n", cycle + 1, rdata, rresp);
    @(negedge clk);
  endtask

  task automatic send_lane(input int lane);
    int unsigned beat;
    int unsigned waited;
    logic taken;

    $fwrite(results, "S %0d %0d\n", lane, cycle);
    for (beat = 0; beat < beat_count[lane]; beat++) begin
      lane_tdata[lane] = beat_data[lane][beat];
      lane_tkeep[lane] = beat_keep[lane][beat];
      lane_tlast[lane] = beat_last[lane][beat];
      lane_tuser[lane] = beat_user[lane][beat];
      lane_tvalid[lane] = 1'b1;
      taken = 1'b0;
      for (waited = 0; !taken; waited++) begin
        if (waited == WAIT_LIMIT) give_up("lane not ready");
        taken = lane_tready[lane] === 1'b1;
        @(negedge clk);
      end
    end
    lane_tvalid[lane] = 1'b0;
    lane_tlast[lane]  = 1'b0;
  endtask

  // Send the frames of one command, each lane on its own
  task automatic send_frames();
    for (int lane = 0; lane < LANES; lane++) begin
      automatic int index = lane;
      if (beat_count[index] != 0) begin
        fork
          send_lane(index);
        join_none
      end
    end
    wait fork;
  endtask

  // Read the beats of a frame command
  task automatic read_frames(input int frames);
    int lane;
    int count;
    int got;

    for (int index = 0; index < LANES; index++) beat_count[index] = 0;
    for (int frame = 0; frame < frames; frame++) begin
      got = $fscanf(commands, " %d %d", lane, count);
      if (got != 2 || lane < 0 || lane >= LANES || count < 1 || count > BEATS_MAX) begin
        give_up("bad frame header");
      end
      beat_count[lane] = count;
      for (int beat = 0; beat < count; beat++) begin
        got = $fscanf(
            commands,
            " %h %h %h %h",
            beat_data[lane][beat],
            beat_keep[lane][beat],
            beat_last[lane][beat],
            beat_user[lane][beat]
        );
        if (got != 4) give_up("bad frame beat");
      end
    end
  endtask

  initial begin
    string command;
    int got;
    int count;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;

    // Hold the reset and quiet inputs, with the data buses at zero
    rst_n = 1'b0;
    lane_tvalid = '0;
    lane_tdata = '0;
    lane_tkeep = '0;
    lane_tlast = '0;
    lane_tuser = '0;
    awvalid = 1'b0;
    awaddr = '0;
    awprot = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '1;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    rready = 1'b0;
    trig_tready = 1'b0;
    nav_tready = 1'b0;

    commands = $fopen("commands", "r");
    results = $fopen("results", "w");
    if (commands == 0 || results == 0) begin
      $display("gate pipe: cannot open the command and result pipes");
      $finish;
    end
    $display("gate pipe: waiting for commands");
    @(negedge clk);

    // Serve commands until the end command or the end of the pipe
    forever begin
      got = $fscanf(commands, " %s", command);
      if (got != 1) give_up("end of the command pipe");
      case (command)
        "X": begin
          got = $fscanf(commands, " %d", count);
          if (got != 1) give_up({"bad arguments of ", command});
          rst_n = 1'b0;
          bready = 1'b0;
          rready = 1'b0;
          trig_tready = 1'b0;
          nav_tready = 1'b0;
          repeat (2) @(negedge clk);
          $fwrite(results, "X %0d %b\n", cycle, control);
          repeat (count + 1) @(negedge clk);
          rst_n = 1'b1;
          bready = 1'b1;
          rready = 1'b1;
          trig_tready = 1'b1;
          nav_tready = 1'b1;
          running = 1'b1;
          $fwrite(results, "D %0d\n", cycle);
        end
        "C": begin
          got = $fscanf(commands, " %d", count);
          if (got != 1) give_up({"bad arguments of ", command});
          repeat (count) @(negedge clk);
          $fwrite(results, "D %0d\n", cycle);
        end
        "W": begin
          got = $fscanf(commands, " %h %h %h", address, data, strobe);
          if (got != 3) give_up({"bad arguments of ", command});
          host_write(address, data, strobe);
        end
        "R": begin
          got = $fscanf(commands, " %h", address);
          if (got != 1) give_up({"bad arguments of ", command});
          host_read(address);
        end
        "F": begin
          got = $fscanf(commands, " %d", count);
          if (got != 1) give_up({"bad arguments of ", command});
          read_frames(count);
          send_frames();
          $fwrite(results, "D %0d\n", cycle);
        end
        "E": begin
          $fwrite(results, "E %0d\n", cycle);
          $fflush(results);
          $display("gate pipe: end at cycle %0d", cycle);
          $finish;
        end
        default: give_up({"unknown command ", command});
      endcase
      $fflush(results);
    end
  end

endmodule
