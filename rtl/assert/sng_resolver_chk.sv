// Resolver checks

module sng_resolver_chk
  import sng_pkg::*;
  import sng_resolver_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic        [ BANKS-1:0] lane_push,
    input trig_entry_t [ BANKS-1:0] lane_push_entry,
    input logic        [ BANKS-1:0] lane_full,
    input logic        [TRIG_W-1:0] m_trig_tdata,
    input logic                     m_trig_tvalid,
    input logic                     m_trig_tready,
    input logic                     trig_sent_valid,
    input logic        [ TAG_W-1:0] trig_sent_tag
);

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned PENDING_W = 12;

  /* verilator lint_off UNUSEDSIGNAL */
  trig_msg_t out_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      out_take;
  logic      out_verdict;

  assign out_msg     = trig_msg_t'(m_trig_tdata);
  assign out_take    = m_trig_tvalid && m_trig_tready;
  assign out_verdict = out_take && (out_msg.kind != MSG_TRIGGER);

  // Count triggers made and not yet sent, per tag
  logic [TAGS-1:0][PENDING_W-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        logic [PENDING_W-1:0] count;
        count = pending[tag];
        for (int lane = 0; lane < BANKS; lane++) begin
          if (lane_push[lane] && (lane_push_entry[lane].tag == TAG_W'(tag))) begin
            count = count + PENDING_W'(lane_push_entry[lane].buy) + PENDING_W'(lane_push_entry[lane].sell);
          end
        end
        if (trig_sent_valid && (trig_sent_tag == TAG_W'(tag))) begin
          count = count - 1'b1;
        end
        pending[tag] <= count;
      end
    end
  end

  // A verdict leaves only after every trigger of its tag
  a_verdict_after_triggers :
  assert property (@(posedge clk) disable iff (!rst_n) out_verdict |-> pending[out_msg.tag] == '0);

  a_sent_was_made :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_sent_valid |-> pending[trig_sent_tag] != '0);

  // Trigger queues never take an entry when full
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_push & lane_full) == '0);

  // Output holds under backpressure
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_trig_tvalid && !m_trig_tready |=> m_trig_tvalid && $stable(
      m_trig_tdata
  ));

  // No trigger stream message from the first cycle of a reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_trig_tvalid);

  a_sent_matches_output :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_sent_valid == (out_take && (out_msg.kind == MSG_TRIGGER)));

endmodule

bind sng_resolver sng_resolver_chk u_resolver_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lane_push      (lane_push),
    .lane_push_entry(lane_push_entry),
    .lane_full      (lane_full),
    .m_trig_tdata   (m_trig_tdata),
    .m_trig_tvalid  (m_trig_tvalid),
    .m_trig_tready  (m_trig_tready),
    .trig_sent_valid(trig_sent.valid),
    .trig_sent_tag  (trig_sent.data)
);
