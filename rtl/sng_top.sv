// Sunangelo-INAV top level

module sng_top
  import sng_pkg::*;
#(
  parameter bit NAV_PUB_EN = 1'b1,
  parameter bit SHADOW_EN = 1'b1
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Market-data lanes
  input  logic [AXIS_W-1:0]      s0_axis_tdata,
  input  logic [AXIS_KEEP_W-1:0] s0_axis_tkeep,
  input  logic                   s0_axis_tlast,
  input  logic                   s0_axis_tuser,
  input  logic                   s0_axis_tvalid,
  output logic                   s0_axis_tready,
  input  logic [AXIS_W-1:0]      s1_axis_tdata,
  input  logic [AXIS_KEEP_W-1:0] s1_axis_tkeep,
  input  logic                   s1_axis_tlast,
  input  logic                   s1_axis_tuser,
  input  logic                   s1_axis_tvalid,
  output logic                   s1_axis_tready,
  input  logic [AXIS_W-1:0]      s2_axis_tdata,
  input  logic [AXIS_KEEP_W-1:0] s2_axis_tkeep,
  input  logic                   s2_axis_tlast,
  input  logic                   s2_axis_tuser,
  input  logic                   s2_axis_tvalid,
  output logic                   s2_axis_tready,
  input  logic [AXIS_W-1:0]      s3_axis_tdata,
  input  logic [AXIS_KEEP_W-1:0] s3_axis_tkeep,
  input  logic                   s3_axis_tlast,
  input  logic                   s3_axis_tuser,
  input  logic                   s3_axis_tvalid,
  output logic                   s3_axis_tready,

  // Host registers
  input  logic [15:0]            s_axil_awaddr,
  input  logic [2:0]             s_axil_awprot,
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [31:0]            s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  output logic [1:0]             s_axil_bresp,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  input  logic [15:0]            s_axil_araddr,
  input  logic [2:0]             s_axil_arprot,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  output logic [31:0]            s_axil_rdata,
  output logic [1:0]             s_axil_rresp,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,

  // Trigger and verdict stream to order entry
  output logic [TRIG_W-1:0]      m_trig_tdata,
  output logic                   m_trig_tvalid,
  input  logic                   m_trig_tready,

  // NAV publish stream
  output logic [NAV_W-1:0]       m_nav_tdata,
  output logic                   m_nav_tvalid,
  input  logic                   m_nav_tready,

  output logic                   irq
);

endmodule
