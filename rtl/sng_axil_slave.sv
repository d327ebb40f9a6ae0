// AXI4-Lite slave front end

module sng_axil_slave
  import sng_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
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
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    output logic                  reg_write,
    output logic [REG_ADDR_W-1:0] reg_write_addr,
    output logic [REG_DATA_W-1:0] reg_write_data,
    output logic [REG_STRB_W-1:0] reg_write_strb,
    input  logic                  reg_write_error,
    output logic [REG_ADDR_W-1:0] reg_read_addr,
    input  logic [REG_DATA_W-1:0] reg_read_data,
    input  logic                  reg_read_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_LOOKUP,
    READ_RESPOND
  } read_state_e;

  logic        address_take;
  logic        data_take;
  logic        address_held;
  logic        data_held;
  logic        address_have;
  logic        data_have;
  logic        write_start;
  logic        write_pending;
  logic        response_open;
  read_state_e read_state;
  logic        read_accept;
  logic        awready_q;
  logic        wready_q;
  logic        arready_q;
  logic        bvalid_q;

  // Drop every ready and response valid with rst_n, in the reset's first cycle too. The handshakes below are
  // formed from these port signals, so none is taken in reset.
  assign s_axil_awready = rst_n && awready_q;
  assign s_axil_wready  = rst_n && wready_q;
  assign s_axil_arready = rst_n && arready_q;
  assign s_axil_bvalid  = rst_n && bvalid_q;
  assign s_axil_rvalid  = rst_n && (read_state == READ_RESPOND);

  // Take address and data in either order, one write at a time
  assign address_take = s_axil_awready && s_axil_awvalid;
  assign data_take = s_axil_wready && s_axil_wvalid;
  assign address_have = address_held || address_take;
  assign data_have = data_held || data_take;
  assign write_start = address_have && data_have;
  assign response_open = s_axil_bvalid && !s_axil_bready;

  always_ff @(posedge clk) begin
    if (address_take) begin
      reg_write_addr <= s_axil_awaddr;
    end
    if (data_take) begin
      reg_write_data <= s_axil_wdata;
      reg_write_strb <= s_axil_wstrb;
    end
  end

  // Keep the readies in registers, low in reset and while a write is open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_held   <= 1'b0;
      data_held      <= 1'b0;
      write_pending  <= 1'b0;
      awready_q      <= 1'b0;
      wready_q       <= 1'b0;
      bvalid_q       <= 1'b0;
      s_axil_bresp   <= RESP_OKAY;
    end else begin
      address_held   <= address_have && !write_start;
      data_held      <= data_have && !write_start;
      write_pending  <= write_start;
      awready_q      <= !address_have && !write_pending && !response_open;
      wready_q       <= !data_have && !write_pending && !response_open;
      if (write_pending) begin
        bvalid_q     <= 1'b1;
        s_axil_bresp <= reg_write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign reg_write = write_pending;

  // Look up in the cycle after the address, answer in the next
  assign read_accept = s_axil_arready && s_axil_arvalid;

  always_ff @(posedge clk) begin
    if (read_accept) begin
      reg_read_addr <= s_axil_araddr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rdata <= '0;
      s_axil_rresp <= RESP_OKAY;
    end else if (read_state == READ_LOOKUP) begin
      s_axil_rdata <= reg_read_error ? '0 : reg_read_data;
      s_axil_rresp <= reg_read_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      arready_q  <= 1'b0;
    end else begin
      arready_q <= 1'b0;
      unique case (read_state)
        READ_IDLE: begin
          if (read_accept) begin
            read_state <= READ_LOOKUP;
          end else begin
            arready_q <= 1'b1;
          end
        end
        READ_LOOKUP: begin
          read_state <= READ_RESPOND;
        end
        READ_RESPOND: begin
          if (s_axil_rready) begin
            read_state <= READ_IDLE;
            arready_q  <= 1'b1;
          end
        end
        default: begin
          read_state <= READ_IDLE;
        end
      endcase
    end
  end

endmodule
