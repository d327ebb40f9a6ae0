// Table command cover points

module sng_table_window_cov
  import sng_pkg::*;
  import sng_regs_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       done,
    input tbl_cmd_t                   cmd,
    input logic                       error,
    input logic                       timeout,
    input logic                       waiting,
    input logic                       hold,
    input logic                       sent,
    input logic      [HOST_PORTS-1:0] host_req_valid,
    input host_req_t                  host_req,
    input logic      [HOST_PORTS-1:0] host_rsp_valid,
    input logic      [HOST_PORTS-1:0] answer_owed,
    input logic                       owed_wait,
    input logic                       bg_rsp_valid,
    input logic                       bg_answer_owed
);

  typedef enum int unsigned {
    RESULT_OK,
    RESULT_ERROR
  } result_e;

  // Each table and operation, with its answer
  covergroup cg_table_command with function sample (
      table_e table_sel, host_op_e op, result_e result
  );
    cp_table: coverpoint table_sel {
      bins symbol = {TBL_SYMBOL};
      bins leg_config = {TBL_LEG_CONFIG};
      bins leg_state = {TBL_LEG_STATE};
      bins list0 = {TBL_LIST0};
      bins list1 = {TBL_LIST1};
      bins basket = {TBL_BASKET};
      bins basket_init = {TBL_BASKET_INIT};
      bins scrub_list0 = {TBL_SCRUB_LIST0};
      bins scrub_list1 = {TBL_SCRUB_LIST1};
      bins scrub_basket = {TBL_SCRUB_BASKET};
      bins indirect = {TBL_INDIRECT};
      bins channel = {TBL_CHANNEL};
      bins leg_basis = {TBL_LEG_BASIS};
    }
    cp_op: coverpoint op {
      bins read = {HOST_READ};
      bins write = {HOST_WRITE};
      bins insert = {HOST_INSERT};
      bins delete = {HOST_DELETE};
    }
    cp_result: coverpoint result {bins ok = {RESULT_OK}; bins error = {RESULT_ERROR};}
    x_table_result: cross cp_table, cp_result;
    x_op_result: cross cp_op, cp_result;
  endgroup

  cg_table_command u_command = new();

  // Sample each finished command
  always @(posedge clk) begin
    if (rst_n && done) begin
      u_command.sample(cmd.table_sel, cmd.op, error ? RESULT_ERROR : RESULT_OK);
    end
  end

  // Symbol command taken with the ignored address bits set
  c_symbol_ignored_bits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  done && !error && (cmd.table_sel == TBL_SYMBOL)
                  && (cmd.addr[SYMBOL_BY_ID-1:$clog2(SYMBOL_PLACES)] != '0));

  // Command withdrawn at the time limit
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) done && timeout);

  // Command held for a scrub check, then sent
  c_held_then_sent :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && hold ##1 waiting && !hold ##1 sent);

  // Basis write withdrawn at the time limit
  c_basis_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) done && timeout && (cmd.table_sel == TBL_LEG_BASIS));

  // Basis write carrying an armed injection
  c_basis_injected :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (|host_req_valid) && host_req.flip.valid && (host_req.table_sel == TBL_LEG_BASIS));

  // Late answers to withdrawn requests, and a request that waits for one
  c_late_answer_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |(answer_owed & host_rsp_valid));
  c_request_waits_for_late_answer :
  cover property (@(posedge clk) disable iff (!rst_n) owed_wait ##1 sent);
  c_bank_answer_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) bg_answer_owed && bg_rsp_valid);

endmodule

bind sng_table_window sng_table_window_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .done          (done),
    .cmd           (cmd),
    .error         (error),
    .timeout       (timeout),
    .waiting       (state == WINDOW_VERDICT),
    .hold          (note_hold),
    .sent          ((|host_req_valid) || bg_req_valid),
    .host_req_valid(host_req_valid),
    .host_req      (host_req),
    .host_rsp_valid(host_rsp_valid),
    .answer_owed   (answer_owed),
    .owed_wait     (((state == WINDOW_HOST_REQ) && !(|host_req_valid))
                    || ((state == WINDOW_BG_REQ) && bg_answer_owed)),
    .bg_rsp_valid  (bg_rsp_valid),
    .bg_answer_owed(bg_answer_owed)
);
