// Slot release and ECC timing checks

module sng_top_chk
  import sng_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input int unsigned                           release_delay,
    input int unsigned                           release_window,
    input logic        [ SLOTS-1:0]              slot_release,
    input logic        [SLICES-1:0]              read_take,
    input logic        [SLICES-1:0]              read_answer,
    input logic        [SLICES-1:0]              entry_write,
    input logic        [SLICES-1:0][ SLOT_W-1:0] entry_slot,
    input logic        [SLICES-1:0]              record_take,
    input order_t      [SLICES-1:0]              record_order,
    input slot_state_e [ SLOTS-1:0]              slot_state,
    input logic        [ SLOTS-1:0][ LANE_W-1:0] slot_lane,
    input logic        [ SLOTS-1:0][FRAME_W-1:0] slot_frame,

    input ecc_report_t [ECC_UNITS-1:0][ECC_REPORTS-1:0] ecc_report,
    input logic                                         ecc_uncorrectable,
    input logic        [   SLICES-1:0]                  gap_take,
    input logic                                         inhibit
);

  localparam int unsigned AGE_MAX = 16;
  localparam int unsigned SINCE_W = 8;

  // A read answers two cycles after it sees the buffer's write stage, and a check is offered the cycle after
  // its counts are sampled. Both come off the bank's window to give the reuse gap.
  localparam int unsigned VIEW_TO_ANSWER = 2;

  int unsigned reuse_gap;
  int unsigned answer_limit;

  assign reuse_gap    = release_window - 1 - VIEW_TO_ANSWER;
  assign answer_limit = release_delay - 1;

  // Age the reads of each slice until they are answered. Bit a holds a read taken a + 1 cycles ago.
  logic [SLICES-1:0][AGE_MAX-1:0] waiting_q;
  logic [SLICES-1:0][AGE_MAX-1:0] waiting_left;
  logic [SLICES-1:0]              read_late;

  always_comb begin
    waiting_left = waiting_q;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int age = 0; age < AGE_MAX; age++) begin
        if (read_answer[slice] && waiting_q[slice][age] && ((waiting_q[slice] >> (age + 1)) == '0)) begin
          waiting_left[slice][age] = 1'b0;
        end
      end
      read_late[slice] = (waiting_left[slice] >> (answer_limit - 1)) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        waiting_q[slice] <= {waiting_left[slice][AGE_MAX-2:0], read_take[slice]};
      end
    end
  end

  // Count the cycles since each slot was released
  logic [SLOTS-1:0][SINCE_W-1:0] since_q;
  logic [SLOTS-1:0][SINCE_W-1:0] since;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      since[slot] = slot_release[slot] ? '0 : since_q[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q <= '1;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (since[slot] != '1) begin
          since_q[slot] <= since[slot] + 1'b1;
        end
      end
    end
  end

  // Name the frame that holds each slot
  logic [SLOTS-1:0][TAG_W-1:0] owner_tag;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      owner_tag[slot] = {slot_lane[slot], slot_frame[slot][TAG_FRAME_W-1:0]};
    end
  end

  // The scrubber drops a released slot's reads release_delay cycles after the release. Every read taken up to
  // the release must have been answered by then.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_read_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) !read_late[slice]);

    a_answer_has_read :
    assert property (@(posedge clk) disable iff (!rst_n) !read_answer[slice] || (waiting_q[slice] != '0));

    // A bank drops the read count of a check offered up to release_window cycles after the release. The slot's
    // next use must not reach a speculation buffer early enough for its reads to be in such a count.
    a_reuse_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_write[slice] || (32'(since[entry_slot[slice]]) >= reuse_gap));

    // Only the current use of a slot may reach the leg state, because nothing after it tells two uses apart
    a_record_of_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(record_take[slice] && record_order[slice].spec) ||
        ((slot_state[record_order[slice].slot] != SLOT_FREE) &&
         (record_order[slice].tag == owner_tag[record_order[slice].slot])));
  end

  // Find the uncorrectable errors that hold the trigger inhibit
  logic sticky_report;

  always_comb begin
    sticky_report = 1'b0;
    for (int unit = 0; unit < ECC_UNITS; unit++) begin
      for (int index = 0; index < ECC_REPORTS; index++) begin
        sticky_report |= ecc_report[unit][index].valid && ecc_report[unit][index].uncorrectable
            && (ecc_report[unit][index].mem inside {ECC_MEM_LIST, ECC_MEM_LEG_STATE, ECC_MEM_LEG_CONFIG});
      end
    end
  end

  a_ecc_inhibit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) sticky_report |-> ##[1:3] inhibit);

  a_ecc_inhibit_held :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_uncorrectable |-> inhibit);

  // The slice drops its own inhibit 4 cycles after the sequencer takes its gap request
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_gap
    a_gap_inhibit_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) gap_take[slice] |-> ##[1:4] inhibit);
  end

endmodule

bind sng_top sng_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .release_delay(u_scrubber.RELEASE_DELAY),
    .release_window(g_bank[0].u_bank.RELEASE_WINDOW),
    .slot_release(ctl.slot_release),
    .read_take({
      leg_read[3].req_valid && leg_read[3].req_ready,
      leg_read[2].req_valid && leg_read[2].req_ready,
      leg_read[1].req_valid && leg_read[1].req_ready,
      leg_read[0].req_valid && leg_read[0].req_ready
    }),
    .read_answer({
      leg_read[3].rsp_valid, leg_read[2].rsp_valid, leg_read[1].rsp_valid, leg_read[0].rsp_valid
    }),
    .entry_write({
      g_slice[3].u_leg_state.u_buffer.write_valid,
      g_slice[2].u_leg_state.u_buffer.write_valid,
      g_slice[1].u_leg_state.u_buffer.write_valid,
      g_slice[0].u_leg_state.u_buffer.write_valid
    }),
    .entry_slot({
      g_slice[3].u_leg_state.u_buffer.write_slot,
      g_slice[2].u_leg_state.u_buffer.write_slot,
      g_slice[1].u_leg_state.u_buffer.write_slot,
      g_slice[0].u_leg_state.u_buffer.write_slot
    }),
    .record_take({
      leg_rec[3].valid && leg_rec[3].ready,
      leg_rec[2].valid && leg_rec[2].ready,
      leg_rec[1].valid && leg_rec[1].ready,
      leg_rec[0].valid && leg_rec[0].ready
    }),
    .record_order({
      leg_rec[3].data.order, leg_rec[2].data.order, leg_rec[1].data.order, leg_rec[0].data.order
    }),
    .slot_state(ctl.slot_state),
    .slot_lane(u_frame_ctl.slot_lane_q),
    .slot_frame(u_frame_ctl.slot_frame_q),
    .ecc_report({
      ecc[12].report, ecc[11].report, ecc[10].report, ecc[9].report, ecc[8].report, ecc[7].report,
      ecc[6].report, ecc[5].report, ecc[4].report, ecc[3].report, ecc[2].report, ecc[1].report, ecc[0].report
    }),
    .ecc_uncorrectable(u_regs.u_ecc.ecc_uncorrectable),
    .gap_take({
      ecc_gap[3].valid && ecc_gap[3].ready,
      ecc_gap[2].valid && ecc_gap[2].ready,
      ecc_gap[1].valid && ecc_gap[1].ready,
      ecc_gap[0].valid && ecc_gap[0].ready
    }),
    .inhibit(ctl.inhibit)
);
