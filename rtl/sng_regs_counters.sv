// Event counter registers

module sng_regs_counters
  import sng_pkg::*;
  import sng_scrub_pkg::*;
  import sng_regs_pkg::*;
  import sng_regs_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sng_regs_access_if.target access,
    sng_ecc_count_if.decode   ecc_count,

    input logic [         LANES-1:0][EV_PARSE_COUNT-1:0] parse_events,
    input logic [         LANES-1:0][EV_TRACK_COUNT-1:0] track_events,
    input logic [        SLICES-1:0][EV_SLICE_COUNT-1:0] slice_events,
    input logic [  EV_OUT_COUNT-1:0]                     out_events,
    input logic [EV_SCRUB_COUNT-1:0]                     scrub_events,

    output logic [IRQ_COUNT-1:0] irq_events
);

  typedef struct packed {
    logic                     hit;
    logic [GROUP_UNIT_W-1:0]  unit;
    logic [GROUP_EVENT_W-1:0] event_index;
  } counter_select_t;

  typedef enum int unsigned {
    GROUP_PARSE,
    GROUP_TRACK,
    GROUP_SLICE,
    GROUP_OUT,
    GROUP_SCRUB,
    GROUP_ECC,
    GROUP_COUNT
  } counter_group_e;

  // Events, one cycle late
  logic            [         LANES-1:0][EV_PARSE_COUNT-1:0] parse_events_q;
  logic            [         LANES-1:0][EV_TRACK_COUNT-1:0] track_events_q;
  logic            [        SLICES-1:0][EV_SLICE_COUNT-1:0] slice_events_q;
  logic            [  EV_OUT_COUNT-1:0]                     out_events_q;
  logic            [EV_SCRUB_COUNT-1:0]                     scrub_events_q;

  // Counter selection
  counter_select_t [   GROUP_COUNT-1:0]                     write_select;
  counter_select_t [   GROUP_COUNT-1:0]                     read_select;
  logic            [   GROUP_COUNT-1:0][     COUNTER_W-1:0] group_count;
  logic                                                     write_counter_hit;
  logic                                                     read_counter_hit;
  logic            [     COUNTER_W-1:0]                     read_counter;
  logic                                                     counter_clear;

  // Decode one counter address of a group
  function automatic counter_select_t select_counter(
      input logic [REG_ADDR_W-1:0] addr, input logic [REG_ADDR_W-1:0] base,
      input int unsigned stride, input int unsigned unit_count, input int unsigned event_count);
    counter_select_t                  result;
    logic            [REG_ADDR_W-1:0] offset;
    int unsigned                      unit_shift;

    unit_shift = $clog2(stride);
    offset = addr - base;
    result.unit = GROUP_UNIT_W'(offset >> unit_shift);
    result.event_index = GROUP_EVENT_W'(offset[REG_ADDR_W-1:2] & REG_ADDR_W'((stride >> 2) - 1));
    result.hit = (addr >= base) && (32'(offset) < unit_count * stride);
    result.hit &= 32'(result.event_index) < event_count;
    return result;
  endfunction

  // Decode counter addresses
  always_comb begin
    write_select[GROUP_PARSE] =
        select_counter(access.write_addr, CNT_PARSE_BASE, CNT_PARSE_STRIDE, LANES, EV_PARSE_COUNT);
    write_select[GROUP_TRACK] =
        select_counter(access.write_addr, CNT_TRACK_BASE, CNT_TRACK_STRIDE, LANES, EV_TRACK_COUNT);
    write_select[GROUP_SLICE] =
        select_counter(access.write_addr, CNT_SLICE_BASE, CNT_SLICE_STRIDE, SLICES, EV_SLICE_COUNT);
    write_select[GROUP_OUT] =
        select_counter(access.write_addr, CNT_OUT_BASE, 4 * EV_OUT_COUNT, 1, EV_OUT_COUNT);
    write_select[GROUP_SCRUB] =
        select_counter(access.write_addr, CNT_SCRUB_BASE, CNT_SCRUB_STRIDE, 1, EV_SCRUB_COUNT);
    write_select[GROUP_ECC] =
        select_counter(access.write_addr, CNT_ECC_BASE, CNT_ECC_STRIDE, ECC_MEMS, EV_ECC_COUNT);
    read_select[GROUP_PARSE] =
        select_counter(access.read_addr, CNT_PARSE_BASE, CNT_PARSE_STRIDE, LANES, EV_PARSE_COUNT);
    read_select[GROUP_TRACK] =
        select_counter(access.read_addr, CNT_TRACK_BASE, CNT_TRACK_STRIDE, LANES, EV_TRACK_COUNT);
    read_select[GROUP_SLICE] =
        select_counter(access.read_addr, CNT_SLICE_BASE, CNT_SLICE_STRIDE, SLICES, EV_SLICE_COUNT);
    read_select[GROUP_OUT] =
        select_counter(access.read_addr, CNT_OUT_BASE, 4 * EV_OUT_COUNT, 1, EV_OUT_COUNT);
    read_select[GROUP_SCRUB] =
        select_counter(access.read_addr, CNT_SCRUB_BASE, CNT_SCRUB_STRIDE, 1, EV_SCRUB_COUNT);
    read_select[GROUP_ECC] =
        select_counter(access.read_addr, CNT_ECC_BASE, CNT_ECC_STRIDE, ECC_MEMS, EV_ECC_COUNT);
  end

  always_comb begin
    write_counter_hit = 1'b0;
    read_counter_hit = 1'b0;
    read_counter = '0;
    for (int unsigned group = 0; group < GROUP_COUNT; group++) begin
      write_counter_hit |= write_select[group].hit;
      read_counter_hit |= read_select[group].hit;
      if (read_select[group].hit) begin
        read_counter = group_count[group];
      end
    end
  end

  // Answer for the counter addresses
  assign access.write_hit = write_counter_hit;
  assign access.read_hit = read_counter_hit;
  assign access.read_data = read_counter;

  // Register events before they count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse_events_q <= '0;
      track_events_q <= '0;
      slice_events_q <= '0;
      out_events_q   <= '0;
      scrub_events_q <= '0;
    end else begin
      parse_events_q <= parse_events;
      track_events_q <= track_events;
      slice_events_q <= slice_events;
      out_events_q   <= out_events;
      scrub_events_q <= scrub_events;
    end
  end

  assign counter_clear = access.write && is_register(
      access.write_addr, REG_COUNTER_CLEAR
  ) && access.write_bits[0];

  // Counter groups
  sng_counters #(
      .UNITS (LANES),
      .EVENTS(EV_PARSE_COUNT)
  ) u_parse_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (parse_events_q),
      .clear_all  (counter_clear),
      .clear_one  (access.write && write_select[GROUP_PARSE].hit),
      .clear_unit (write_select[GROUP_PARSE].unit[1:0]),
      .clear_event(write_select[GROUP_PARSE].event_index),
      .read_unit  (read_select[GROUP_PARSE].unit[1:0]),
      .read_event (read_select[GROUP_PARSE].event_index),
      .read_count (group_count[GROUP_PARSE])
  );

  sng_counters #(
      .UNITS (LANES),
      .EVENTS(EV_TRACK_COUNT)
  ) u_track_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (track_events_q),
      .clear_all  (counter_clear),
      .clear_one  (access.write && write_select[GROUP_TRACK].hit),
      .clear_unit (write_select[GROUP_TRACK].unit[1:0]),
      .clear_event(write_select[GROUP_TRACK].event_index[2:0]),
      .read_unit  (read_select[GROUP_TRACK].unit[1:0]),
      .read_event (read_select[GROUP_TRACK].event_index[2:0]),
      .read_count (group_count[GROUP_TRACK])
  );

  sng_counters #(
      .UNITS (SLICES),
      .EVENTS(EV_SLICE_COUNT)
  ) u_slice_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (slice_events_q),
      .clear_all  (counter_clear),
      .clear_one  (access.write && write_select[GROUP_SLICE].hit),
      .clear_unit (write_select[GROUP_SLICE].unit[1:0]),
      .clear_event(write_select[GROUP_SLICE].event_index),
      .read_unit  (read_select[GROUP_SLICE].unit[1:0]),
      .read_event (read_select[GROUP_SLICE].event_index),
      .read_count (group_count[GROUP_SLICE])
  );

  sng_counters #(
      .UNITS (1),
      .EVENTS(EV_OUT_COUNT)
  ) u_out_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (out_events_q),
      .clear_all  (counter_clear),
      .clear_one  (access.write && write_select[GROUP_OUT].hit),
      .clear_unit (1'b0),
      .clear_event(write_select[GROUP_OUT].event_index[1:0]),
      .read_unit  (1'b0),
      .read_event (read_select[GROUP_OUT].event_index[1:0]),
      .read_count (group_count[GROUP_OUT])
  );

  sng_counters #(
      .UNITS (1),
      .EVENTS(EV_SCRUB_COUNT)
  ) u_scrub_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (scrub_events_q),
      .clear_all  (counter_clear),
      .clear_one  (access.write && write_select[GROUP_SCRUB].hit),
      .clear_unit (1'b0),
      .clear_event(write_select[GROUP_SCRUB].event_index[2:0]),
      .read_unit  (1'b0),
      .read_event (read_select[GROUP_SCRUB].event_index[2:0]),
      .read_count (group_count[GROUP_SCRUB])
  );

  // Hand the ECC group to the ECC registers
  assign ecc_count.clear_all = counter_clear;
  assign ecc_count.clear_one = access.write && write_select[GROUP_ECC].hit;
  assign ecc_count.clear_unit = write_select[GROUP_ECC].unit;
  assign ecc_count.clear_event = write_select[GROUP_ECC].event_index[0];
  assign ecc_count.read_unit = read_select[GROUP_ECC].unit;
  assign ecc_count.read_event = read_select[GROUP_ECC].event_index[0];
  assign group_count[GROUP_ECC] = ecc_count.read_count;

  // Collect the interrupt sources among the events
  always_comb begin
    irq_events = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      irq_events[IRQ_GAP] |= track_events_q[lane][EV_TRACK_GAP];
      for (int unsigned kill = EV_PARSE_KILL_LENGTH; kill <= EV_PARSE_KILL_OVERFLOW; kill++) begin
        irq_events[IRQ_FRAME_KILL] |= parse_events_q[lane][kill];
      end
    end
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      irq_events[IRQ_INSERT_FAIL] |= slice_events_q[slice][EV_SLICE_INSERT_FAIL];
    end
    irq_events[IRQ_SCRUB_CORRECT] = scrub_events_q[EV_SCRUB_CORRECT];
    irq_events[IRQ_SWAP_DONE] = scrub_events_q[EV_SCRUB_SWAP];
  end

endmodule
