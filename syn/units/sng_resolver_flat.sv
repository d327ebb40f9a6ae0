// Resolver with flat stream ports

module sng_resolver_flat
  import sng_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  cfg_t                                cfg,
           sng_ctl_if.unit                      ctl,
    input  logic             [       BANKS-1:0] eval_in_valid,
    input  eval_t            [       BANKS-1:0] eval_in_data,
    output logic             [       BANKS-1:0] eval_in_ready,
    input  logic                                verdict_msg_valid,
    input  trig_msg_t                           verdict_msg_data,
    output logic                                verdict_msg_ready,
    output logic                                trig_sent_valid,
    output logic             [       TAG_W-1:0] trig_sent_data,
    output logic             [      TRIG_W-1:0] m_trig_tdata,
    output logic                                m_trig_tvalid,
    input  logic                                m_trig_tready,
           sng_host_if.unit                     host,
           sng_drain_if.unit                    drain,
    output logic             [EV_OUT_COUNT-1:0] events,
    output logic                                init_done
);

  sng_stream_if #(
      .T(eval_t)
  ) eval_in[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(trig_msg_t)
  ) verdict_msg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_pulse_if #(
      .T(logic [TAG_W-1:0])
  ) trig_sent (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_in
    assign eval_in[bank].valid = eval_in_valid[bank];
    assign eval_in[bank].data  = eval_in_data[bank];
    assign eval_in_ready[bank] = eval_in[bank].ready;
  end

  assign verdict_msg.valid = verdict_msg_valid;
  assign verdict_msg.data = verdict_msg_data;
  assign verdict_msg_ready = verdict_msg.ready;
  assign trig_sent_valid = trig_sent.valid;
  assign trig_sent_data = trig_sent.data;

  sng_resolver u_resolver (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .ctl          (ctl),
      .eval_in      (eval_in),
      .verdict_msg  (verdict_msg),
      .trig_sent    (trig_sent),
      .m_trig_tdata (m_trig_tdata),
      .m_trig_tvalid(m_trig_tvalid),
      .m_trig_tready(m_trig_tready),
      .host         (host),
      .drain        (drain),
      .events       (events),
      .init_done    (init_done)
  );

endmodule
