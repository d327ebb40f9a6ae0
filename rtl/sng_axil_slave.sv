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

  logic        write_pending;
  logic        write_idle;
  logic        write_accept;
  read_state_e read_state;
  logic        read_accept;

  // Take address and data together, one write at a time
  assign write_idle = !write_pending && !s_axil_bvalid;
  assign write_accept = rst_n && s_axil_awvalid && s_axil_wvalid && write_idle;
  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;

  always_ff @(posedge clk) begin
    if (write_accept) begin
      reg_write_addr <= s_axil_awaddr;
      reg_write_data <= s_axil_wdata;
      reg_write_strb <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      write_pending <= write_accept;
      if (write_pending) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= reg_write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  assign reg_write = write_pending;

  // Look up in the cycle after the address, answer in the next
  assign read_accept = rst_n && (read_state == READ_IDLE) && s_axil_arvalid;
  assign s_axil_arready = read_accept;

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
    end else begin
      unique case (read_state)
        READ_IDLE: begin
          if (read_accept) begin
            read_state <= READ_LOOKUP;
          end
        end
        READ_LOOKUP: begin
          read_state <= READ_RESPOND;
        end
        READ_RESPOND: begin
          if (s_axil_rready) begin
            read_state <= READ_IDLE;
          end
        end
        default: begin
          read_state <= READ_IDLE;
        end
      endcase
    end
  end

  assign s_axil_rvalid = (read_state == READ_RESPOND);

endmodule
