// Sequencer cover points

module sng_venue_pipe_cov
  import sng_pkg::*;
  import sng_frame_ctl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           granted,
    input logic                           copy,
    input logic     [                7:0] rtype,
    input logic                           accepted,
    input logic                           duplicate,
    input logic                           killed,
    input logic                           known,
    input logic                           gap_declared,
    input logic                           gap_held,
    input logic                           ecc_gap,
    input logic                           ecc_gap_waits,
    input logic                           ecc_gap_first,
    input logic     [LANES_PER_VENUE-1:0] verdict_valid,
    input verdict_t [LANES_PER_VENUE-1:0] verdict
);

  typedef enum int unsigned {
    ORDER_FIRST,
    ORDER_TWIN
  } order_e;

  typedef enum int unsigned {
    STATUS_PENDING,
    STATUS_COMMIT,
    STATUS_KILL
  } status_e;

  // Record kinds against the twin order
  covergroup cg_twin_order with function sample (logic [7:0] kind, logic lane, order_e order);
    cp_kind: coverpoint kind {
      bins quote = {REC_QUOTE};
      bins trade = {REC_TRADE};
      bins halt = {REC_HALT};
      bins resume = {REC_RESUME};
      bins snapshot = {REC_SNAPSHOT};
      bins heartbeat = {REC_HEARTBEAT};
    }
    cp_copy: coverpoint lane {bins copy_a = {1'b0}; bins copy_b = {1'b1};}
    cp_order: coverpoint order {bins first = {ORDER_FIRST}; bins twin = {ORDER_TWIN};}
    x_kind_copy_order: cross cp_kind, cp_copy, cp_order;
  endgroup

  // Record kinds against the verdict known when the record goes
  covergroup cg_twin_verdict with function sample (logic [7:0] kind, logic lane, status_e status);
    cp_kind: coverpoint kind {
      bins quote = {REC_QUOTE};
      bins trade = {REC_TRADE};
      bins halt = {REC_HALT};
      bins resume = {REC_RESUME};
      bins snapshot = {REC_SNAPSHOT};
      bins heartbeat = {REC_HEARTBEAT};
    }
    cp_copy: coverpoint lane {bins copy_a = {1'b0}; bins copy_b = {1'b1};}
    cp_status: coverpoint status {
      bins pending = {STATUS_PENDING}; bins commit = {STATUS_COMMIT}; bins kill = {STATUS_KILL};
    }
    x_kind_copy_status: cross cp_kind, cp_copy, cp_status;
  endgroup

  // Verdict reasons on each copy
  covergroup cg_verdict_reason with function sample (logic lane, verdict_reason_e reason);
    cp_copy: coverpoint lane {bins copy_a = {1'b0}; bins copy_b = {1'b1};}
    cp_reason: coverpoint reason {
      bins commit = {VR_COMMIT};
      bins fcs = {VR_FCS};
      bins trunc = {VR_TRUNC};
      bins maxlen = {VR_MAXLEN};
      bins udp_csum = {VR_UDP_CSUM};
      bins timeout = {VR_TIMEOUT};
      bins overflow = {VR_OVERFLOW};
    }
    x_copy_reason: cross cp_copy, cp_reason;
  endgroup

  cg_twin_order u_twin_order = new();
  cg_twin_verdict u_twin_verdict = new();
  cg_verdict_reason u_verdict_reason = new();

  // Sample the granted record and the verdicts
  always @(posedge clk) begin
    if (rst_n) begin
      if (granted && (accepted || duplicate)) begin
        u_twin_order.sample(rtype, copy, duplicate ? ORDER_TWIN : ORDER_FIRST);
      end
      if (granted && (accepted || killed)) begin
        u_twin_verdict.sample(rtype, copy,
                              killed ? STATUS_KILL : (known ? STATUS_COMMIT : STATUS_PENDING));
      end
      for (int lane = 0; lane < LANES_PER_VENUE; lane++) begin
        if (verdict_valid[lane]) begin
          u_verdict_reason.sample(1'(lane), verdict[lane].reason);
        end
      end
    end
  end

  // Gap declared, and declared after the record was held
  c_gap_declared :
  cover property (@(posedge clk) disable iff (!rst_n) gap_declared);

  c_gap_held :
  cover property (@(posedge clk) disable iff (!rst_n) gap_declared && gap_held);

  // Slice gap request declared, and the request and a lane's gap taking turns
  c_ecc_gap :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_gap);

  c_ecc_gap_waits :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_gap_waits);

  c_ecc_gap_first :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_gap_first);

endmodule

bind sng_venue_pipe sng_venue_pipe_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .granted      (|grant),
    .copy         (sel),
    .rtype        (rec.body.rtype),
    .accepted     (accept),
    .duplicate    (action[sel] == ACT_DUPLICATE),
    .killed       (action[sel] == ACT_KILLED),
    .known        (known[sel]),
    .gap_declared (accept && declares_gap[sel]),
    .gap_held     (age_q[sel] != '0),
    .ecc_gap      (ecc_take),
    .ecc_gap_waits(accept && declares_gap[sel] && ecc_valid),
    .ecc_gap_first(ecc_take && ((head_valid[0] && age_q[0] >= gap_hold)
                                || (head_valid[1] && age_q[1] >= gap_hold))),
    .verdict_valid(verdict_valid),
    .verdict      (verdict)
);
