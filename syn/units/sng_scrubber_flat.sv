// Scrubber with flat bank and slice ports

module sng_scrubber_flat
  import sng_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  cfg_t                                            cfg,
           sng_ctl_if.unit                                  ctl,
    output logic            [         BANKS-1:0]            bg_req_valid,
    output bg_req_t         [         BANKS-1:0]            bg_req,
    input  logic            [         BANKS-1:0]            bg_req_ready,
    input  logic            [         BANKS-1:0]            bg_rsp_valid,
    input  bg_rsp_t         [         BANKS-1:0]            bg_rsp,
    output logic            [         BANKS-1:0]            fix_valid,
    output fix_t            [         BANKS-1:0]            fix_data,
    input  logic            [         BANKS-1:0]            fix_ready,
    output logic            [        SLICES-1:0]            leg_req_valid,
    output logic            [        SLICES-1:0][LEG_W-1:0] leg_req_leg,
    input  logic            [        SLICES-1:0]            leg_req_ready,
    input  logic            [        SLICES-1:0]            leg_rsp_valid,
    input  leg_view_t       [        SLICES-1:0]            leg_rsp,
           sng_wset_if.ctl                                  wset,
           sng_host_if.unit                                 host,
    output logic            [EV_SCRUB_COUNT-1:0]            events,
    output logic                                            init_done
);

  sng_bg_if bg[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(fix_t)
  ) fix_out[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_leg_read_if leg[SLICES] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bg_req_valid[bank]  = bg[bank].req_valid;
    assign bg_req[bank]        = bg[bank].req;
    assign bg[bank].req_ready  = bg_req_ready[bank];
    assign bg[bank].rsp_valid  = bg_rsp_valid[bank];
    assign bg[bank].rsp        = bg_rsp[bank];
    assign fix_valid[bank]     = fix_out[bank].valid;
    assign fix_data[bank]      = fix_out[bank].data;
    assign fix_out[bank].ready = fix_ready[bank];
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign leg_req_valid[slice] = leg[slice].req_valid;
    assign leg_req_leg[slice]   = leg[slice].req_leg;
    assign leg[slice].req_ready = leg_req_ready[slice];
    assign leg[slice].rsp_valid = leg_rsp_valid[slice];
    assign leg[slice].rsp       = leg_rsp[slice];
  end

  sng_scrubber #(
      .SHADOW_EN(SHADOW_EN)
  ) u_scrubber (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .ctl      (ctl),
      .bg       (bg),
      .fix_out  (fix_out),
      .leg      (leg),
      .wset     (wset),
      .host     (host),
      .events   (events),
      .init_done(init_done)
  );

endmodule
