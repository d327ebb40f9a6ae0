// Resolver testbench harness

module sng_resolver_harness
  import sng_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           trigger_enable,
    input  logic [            2*SLOTS-1:0] slot_state,
    input  logic [              SLOTS-1:0] slot_release,
    input  logic                           inhibit,
    input  logic [              BANKS-1:0] eval_valid,
    input  logic [BANKS*$bits(eval_t)-1:0] eval_data,
    output logic [              BANKS-1:0] eval_ready,
    input  logic                           verdict_valid,
    input  logic [             TRIG_W-1:0] verdict_data,
    output logic                           verdict_ready,
    output logic                           trig_sent_valid,
    output logic [              TAG_W-1:0] trig_sent_tag,
    output logic [             TRIG_W-1:0] m_trig_tdata,
    output logic                           m_trig_tvalid,
    input  logic                           m_trig_tready,
    input  logic                           host_req_valid,
    input  logic [  $bits(host_req_t)-1:0] host_req_data,
    output logic                           host_req_ready,
    output logic                           host_rsp_valid,
    output logic [  $bits(host_rsp_t)-1:0] host_rsp_data,
    output logic [             EPOCHS-1:0] busy,
    output logic [       EV_OUT_COUNT-1:0] events,
    output logic                           init_done
);

  typedef slot_state_e [SLOTS-1:0] slot_states_t;

  cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.trigger_enable = trigger_enable;
  end

  sng_ctl_if ctl (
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
  sng_host_if host (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_drain_if drain (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sng_stream_if #(
      .T(eval_t)
  ) eval_in[BANKS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ctl.slot_state   = slot_states_t'(slot_state);
  assign ctl.slot_release = slot_release;
  assign ctl.epoch        = '0;
  assign ctl.drained      = '0;
  assign ctl.inhibit      = inhibit;
  assign ctl.gap_sweep    = 1'b0;
  assign ctl.sweep_token  = '0;

  for (genvar lane = 0; lane < BANKS; lane++) begin : g_lane
    assign eval_in[lane].valid = eval_valid[lane];
    assign eval_in[lane].data  = eval_t'(eval_data[lane*$bits(eval_t)+:$bits(eval_t)]);
    assign eval_ready[lane]    = eval_in[lane].ready;
  end

  assign verdict_msg.valid = verdict_valid;
  assign verdict_msg.data  = trig_msg_t'(verdict_data);
  assign verdict_ready     = verdict_msg.ready;
  assign trig_sent_valid   = trig_sent.valid;
  assign trig_sent_tag     = trig_sent.data;
  assign host.req_valid    = host_req_valid;
  assign host.req          = host_req_t'(host_req_data);
  assign host_req_ready    = host.req_ready;
  assign host_rsp_valid    = host.rsp_valid;
  assign host_rsp_data     = host.rsp;
  assign busy              = drain.busy;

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
