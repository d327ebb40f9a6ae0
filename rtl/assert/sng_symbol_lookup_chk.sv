// Symbol lookup checks

module sng_symbol_lookup_chk
  import sng_pkg::*;
  import sng_hash_pkg::*;
  import sng_symbol_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               init_done,
    input logic                                               in_valid,
    input logic                                               in_ready,
    input logic        [              ID_W-1:0]               in_id,
    input logic        [          BUCKET_W-1:0]               in_bucket0,
    input logic        [          BUCKET_W-1:0]               in_bucket1,
    input logic                                               out_valid,
    input logic                                               out_ready,
    input leg_rec_t                                           out_data,
    input logic                                               host_req_valid,
    input logic                                               host_req_ready,
    input logic                                               host_rsp_valid,
    input logic        [            EPOCHS-1:0]               busy,
    input logic                                               look_valid,
    input logic        [           EPOCH_W-1:0]               look_epoch,
    input logic        [SYM_WAYS*SYM_SLOTS-1:0]               look_match,
    input sym_bucket_t [          SYM_WAYS-1:0]               look_bucket,
    input logic                                               look_dirty,
    input logic                                               hold,
    input logic                                               push,
    input leg_rec_t                                           push_data,
    input logic        [          SYM_WAYS-1:0][SYM_SLOTS-1:0] bad,
    input logic        [                   2:0]               out_count,
    input logic                                               lookup_room,
    input logic        [          SYM_WAYS-1:0]               engine_request,
    input logic        [          SYM_WAYS-1:0][BUCKET_W-1:0] engine_addr,
    input logic                                               engine_grant,
    input logic        [                   6:0]               engine_wait,
    input logic        [          SYM_WAYS-1:0]               engine_write,
    input logic                                               patrol_request,
    input logic                                               patrol_grant,
    input logic        [                   6:0]               patrol_wait,
    input logic                                               patrol_check,
    input logic                                               writeback_valid,
    input logic                                               writeback_stale,
    input logic                                               writeback_write,
    input logic        [          SYM_WAYS-1:0]               write_en,
    input ecc_report_t [       ECC_REPORTS-1:0]               report,
    input logic                                               miss_event,
    input logic                                               fail_event
);

  logic host_pending_q;

  // Track the one host request in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
    end else if (host_req_valid && host_req_ready) begin
      host_pending_q <= 1'b1;
    end else if (host_rsp_valid) begin
      host_pending_q <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold off the checks that look back for the first cycle after reset, whose past values can predate a reset of
  // one edge. The flop gates their antecedents, because disable iff reads its current value, already set then.
  logic was_up_q;

  always_ff @(posedge clk) was_up_q <= rst_n;

  // Ports stay closed until the sweep ends
  a_in_closed_in_init :
  assert property (!init_done |-> !in_ready);
  a_host_closed_in_init :
  assert property (!init_done |-> !host_req_ready);

  // Input buckets are the package hashes of the ID
  a_bucket0_hash :
  assert property (in_valid && in_ready |-> in_bucket0 == bucket_hash(in_id, 0));
  a_bucket1_hash :
  assert property (in_valid && in_ready |-> in_bucket1 == bucket_hash(in_id, 1));

  // Output holds until taken
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_out_known :
  assert property (!$isunknown(out_valid));

  // Queue never overflows
  a_queue_bound :
  assert property (out_count <= 3'd4);

  // Every held record is reported busy and nothing else is
  a_busy_empty :
  assert property (!look_valid && !hold && (out_count == '0) |-> (busy == '0));
  a_busy_out :
  assert property (out_valid |-> busy[out_data.order.epoch]);
  a_busy_look :
  assert property (look_valid |-> busy[look_epoch]);

  // A moved entry seen twice gives one leg
  for (genvar first = 0; first < SYM_WAYS * SYM_SLOTS; first++) begin : g_first
    for (genvar second = first + 1; second < SYM_WAYS * SYM_SLOTS; second++) begin : g_second
      a_one_leg :
      assert property (look_valid && !hold && !look_dirty && look_match[first] && look_match[second] |->
          look_bucket[first/SYM_SLOTS][first%SYM_SLOTS].leg
          == look_bucket[second/SYM_SLOTS][second%SYM_SLOTS].leg);
    end
  end

  // One response per request, and none unasked
  a_rsp_pending :
  assert property (host_rsp_valid |-> host_pending_q);
  a_no_overlap :
  assert property (host_pending_q && !host_rsp_valid |-> !host_req_ready);
  a_fail_with_rsp :
  assert property (fail_event |-> host_rsp_valid);

  // The engine never reads and writes one way together
  a_engine_port :
  assert property ((engine_request & engine_write) == '0);

  // Engine reads take only cycles that no lookup reads in
  a_grant_alone :
  assert property (engine_grant |-> !(in_valid && in_ready));
  a_grant_asked :
  assert property (engine_grant |-> (engine_request != '0));
  a_idle_granted :
  assert property ((engine_request != '0) && !(in_valid && in_ready) && !hold && (patrol_wait != 7'd64)
                   |-> engine_grant);

  // One reader a cycle, and none while a record waits for its corrected words
  a_one_reader :
  assert property ($onehot0({in_valid && in_ready, engine_grant, patrol_grant}));
  a_hold_closed :
  assert property (hold |-> !in_ready && !engine_grant && !patrol_grant);

  // No raw compare is used beside an error, and only a bad place loses a record
  a_raw_clean :
  assert property (push && !hold |-> !look_dirty);
  a_lost_bad :
  assert property (push && push_data.lost |-> hold && (bad != '0));
  a_lost_no_miss :
  assert property (push |=> !miss_event);

  // Patrol reads wait at most 64 cycles and never overlap a write-back
  a_patrol_wait_bound :
  assert property (patrol_wait <= 7'd64);
  a_patrol_forced :
  assert property (patrol_request && (patrol_wait == 7'd64) && !hold && (engine_wait != 7'd64) |-> patrol_grant);
  a_patrol_one_row :
  assert property (patrol_grant |-> !patrol_check && !writeback_valid);
  a_writeback_fresh :
  assert property (writeback_write |-> writeback_valid && !writeback_stale);
  a_writeback_yields :
  assert property (writeback_write |-> (write_en & ~engine_write) != '0);

  // Every report names the symbol table of this slice
  for (genvar lane = 0; lane < ECC_REPORTS; lane++) begin : g_report
    a_report_mem :
    assert property (report[lane].valid |-> report[lane].mem == ECC_MEM_SYMBOL && report[lane].slice == '0
                     && !report[lane].set);
  end

  // A waiting read holds its request and gets the port within 64 cycles
  a_request_held :
  assert property ((engine_request != '0) && !engine_grant |=> $stable(
      engine_request
  ) && $stable(
      engine_addr
  ));
  a_wait_bound :
  assert property (engine_wait <= 7'd64);
  a_forced_slot :
  assert property ((engine_request != '0) && (engine_wait == 7'd64) && !hold |-> engine_grant);

  // The input closes only for a full queue, the sweep, a forced slot or a record held for correction
  a_refuse_forced :
  assert property (lookup_room && !in_ready |-> (engine_wait == 7'd64) || (patrol_wait == 7'd64) || hold);

  // Misses follow a lookup, or a record held for its corrected words
  a_miss_after_lookup :
  assert property (was_up_q && miss_event |-> $past(look_valid || hold));

endmodule

bind sng_symbol_lookup sng_symbol_lookup_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .in_valid      (rec_in.valid),
    .in_ready      (rec_in.ready),
    .in_id         (rec_in.data.body.id),
    .in_bucket0    (rec_in.data.bucket0),
    .in_bucket1    (rec_in.data.bucket1),
    .out_valid     (rec_out.valid),
    .out_ready     (rec_out.ready),
    .out_data      (rec_out.data),
    .host_req_valid(host.req_valid),
    .host_req_ready(host.req_ready),
    .host_rsp_valid(host.rsp_valid),
    .busy          (drain.busy),
    .look_valid    (look_valid_q),
    .look_epoch    (look_order_q.epoch),
    .look_match    (look_match),
    .look_bucket   (look_bucket),
    .look_dirty    (look_dirty),
    .hold          (fix_valid_q),
    .push          (push),
    .push_data     (push_data),
    .bad           (bad_q),
    .out_count     (out_count),
    .lookup_room   (lookup_room),
    .engine_request(table_rd_req),
    .engine_addr   (table_rd_addr),
    .engine_grant  (table_grant),
    .engine_wait   (table_wait_q),
    .engine_write  (table_we),
    .patrol_request(patrol_req),
    .patrol_grant  (patrol_grant),
    .patrol_wait   (patrol_wait_q),
    .patrol_check  (patrol_check_q),
    .writeback_valid(wb_valid_q),
    .writeback_stale(wb_stale_q),
    .writeback_write(wb_write),
    .write_en      (write_en),
    .report        (ecc.report),
    .miss_event    (events[EV_SLICE_LOOKUP_MISS]),
    .fail_event    (events[EV_SLICE_INSERT_FAIL])
);
