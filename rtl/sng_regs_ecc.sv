// ECC status, counters, logs and injection registers

module sng_regs_ecc
  import sng_pkg::*;
  import sng_regs_pkg::*;
  import sng_regs_decode_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sng_regs_access_if.target access,
    sng_ecc_count_if.group    count,

    input ecc_report_t [ECC_UNITS-1:0][ECC_REPORTS-1:0] ecc_report,
    sng_ecc_ctl_if.regs ecc_ctl,

    output logic      [15:0] patrol_interval,
    output logic             inject_armed,
    output table_e           inject_table,
    output ecc_flip_t        inject_flip,
    input  logic             inject_used,

    output logic any_corrected,
    output logic any_uncorrectable
);

  localparam int unsigned REPORTS = ECC_UNITS * ECC_REPORTS;
  localparam int unsigned PICK_LEVELS = $clog2(REPORTS);
  localparam int unsigned STEP_W = $clog2(REPORTS + 1);

  // Error chosen for a log: lowest memory code, then lowest slice
  typedef struct packed {
    logic                  idle;
    ecc_mem_e              mem;
    logic [SLICE_W-1:0]    slice;
    logic                  set;
    logic [ECC_ADDR_W-1:0] addr;
  } ecc_pick_t;

  ecc_inject_reg_t                                                     ecc_inject;
  ecc_report_t     [     REPORTS-1:0]                                  report_q;
  logic                                                                sticky_found;
  logic            [    ECC_MEMS-1:0][EV_ECC_COUNT-1:0][   STEP_W-1:0] ecc_step;
  logic            [    ECC_MEMS-1:0][EV_ECC_COUNT-1:0][   STEP_W-1:0] ecc_step_q;
  logic            [    ECC_MEMS-1:0][EV_ECC_COUNT-1:0][COUNTER_W-1:0] ecc_count;
  ecc_pick_t                                                           corrected_pick;
  ecc_pick_t                                                           uncorrectable_pick;
  ecc_pick_t                                                           corrected_pick_q;
  ecc_pick_t                                                           uncorrectable_pick_q;
  logic                                                                ecc_clear_all_q;
  logic                                                                ecc_clear_one_q;
  logic            [GROUP_UNIT_W-1:0]                                  ecc_clear_unit_q;
  logic                                                                ecc_clear_event_q;
  logic                                                                ecc_uncorrectable;
  logic                                                                ecc_status_clear;
  logic                                                                ecc_log_clear;
  logic                                                                ecc_log_clear_q;
  logic                                                                ecc_rebuild;
  ecc_log_reg_t                                                        corrected_log;
  ecc_log_reg_t                                                        uncorrectable_log;
  logic                                                                write_hit;
  logic                                                                read_hit;
  logic            [  REG_DATA_W-1:0]                                  read_data;
  logic            [   COUNTER_W-1:0]                                  read_count;

  // Decode the ECC registers
  always_comb begin
    write_hit = 1'b0;
    for (int unsigned index = 0; index < ECC_REGISTERS; index++) begin
      write_hit |= is_register(access.write_addr, ECC_REGISTER_OFFSETS[index]);
    end
  end

  // Read the ECC registers
  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (is_register(access.read_addr, REG_ECC_STATUS)) begin
      read_data[ECC_STATUS_UNCORRECTABLE] = ecc_uncorrectable;
    end else if (is_register(access.read_addr, REG_PATROL_INTERVAL)) begin
      read_data[15:0] = patrol_interval;
    end else if (is_register(access.read_addr, REG_ECC_INJECT)) begin
      read_data = ecc_inject;
    end else if (is_register(access.read_addr, REG_ECC_CORR_LOG)) begin
      read_data = corrected_log;
    end else if (is_register(access.read_addr, REG_ECC_UNCORR_LOG)) begin
      read_data = uncorrectable_log;
    end else begin
      read_hit = 1'b0;
    end
  end

  assign access.write_hit = write_hit;
  assign access.read_hit  = read_hit;
  assign access.read_data = read_data;

  // Write the patrol interval and the injection, which its first use disarms
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patrol_interval <= '0;
      ecc_inject      <= '0;
    end else begin
      if (inject_used) begin
        ecc_inject.armed <= 1'b0;
      end
      if (access.write) begin
        if (is_register(access.write_addr, REG_PATROL_INTERVAL)) begin
          patrol_interval <= (patrol_interval & ~access.write_mask[15:0]) | access.write_bits[15:0];
        end
        if (is_register(access.write_addr, REG_ECC_INJECT)) begin
          ecc_inject <= (ecc_inject & ~(access.write_mask & ECC_INJECT_MASK))
              | (access.write_bits & ECC_INJECT_MASK);
        end
      end
    end
  end

  // Hand the injection to the table window
  assign inject_armed = ecc_inject.armed;
  assign inject_table = table_e'(ecc_inject.table_sel);
  assign inject_flip  = '{valid: 1'b1, two: ecc_inject.two, bit0: ecc_inject.bit0, bit1: ecc_inject.bit1};

  // Register the reports, filling in the slice from the unit's place
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      for (int unsigned unit = 0; unit < ECC_UNITS; unit++) begin
        for (int unsigned index = 0; index < ECC_REPORTS; index++) begin
          report_q[unit*ECC_REPORTS+index] <= ecc_report[unit][index];
          report_q[unit*ECC_REPORTS+index].slice <= (unit < EU_SCRUB) ? SLICE_W'(unit % SLICES) : '0;
        end
      end
    end
  end

  // Flag the sources and the sticky status
  always_comb begin
    any_corrected = 1'b0;
    any_uncorrectable = 1'b0;
    sticky_found = 1'b0;
    for (int unsigned index = 0; index < REPORTS; index++) begin
      any_corrected |= report_q[index].valid && !report_q[index].uncorrectable;
      any_uncorrectable |= report_q[index].valid && report_q[index].uncorrectable;
      sticky_found |= report_q[index].valid
          && ecc_sets_status(report_q[index].uncorrectable, report_q[index].count_only, report_q[index].mem);
    end
  end

  // Count the reports of each memory in an adder tree
  always_comb begin
    logic [(1<<PICK_LEVELS)-1:0][STEP_W-1:0] node;

    for (int unsigned mem = 0; mem < ECC_MEMS; mem++) begin
      for (int unsigned kind = 0; kind < EV_ECC_COUNT; kind++) begin
        node = '0;
        for (int unsigned index = 0; index < REPORTS; index++) begin
          node[index] = STEP_W'(report_q[index].valid && (report_q[index].mem == ecc_mem_e'(mem))
                                && (report_q[index].uncorrectable == (kind == EV_ECC_UNCORRECTABLE)));
        end
        for (int unsigned level = 0; level < PICK_LEVELS; level++) begin
          for (int unsigned index = 0; index < ((1 << PICK_LEVELS) >> (level + 1)); index++) begin
            node[index] = node[2*index] + node[2*index+1];
          end
        end
        ecc_step[mem][kind] = node[0];
      end
    end
  end

  // Pick the error each log takes in a compare tree
  function automatic ecc_pick_t pick_report(input ecc_report_t [REPORTS-1:0] reports,
                                            input logic uncorrectable);
    ecc_pick_t [(1<<PICK_LEVELS)-1:0] node;

    node = '1;
    for (int unsigned index = 0; index < REPORTS; index++) begin
      node[index].idle = !(reports[index].valid && (reports[index].uncorrectable == uncorrectable));
      node[index].mem = reports[index].mem;
      node[index].slice = reports[index].slice;
      node[index].set = reports[index].set;
      node[index].addr = reports[index].addr;
    end
    for (int unsigned level = 0; level < PICK_LEVELS; level++) begin
      for (int unsigned index = 0; index < ((1 << PICK_LEVELS) >> (level + 1)); index++) begin
        if ({node[2*index+1].idle, node[2*index+1].mem, node[2*index+1].slice}
            < {node[2*index].idle, node[2*index].mem, node[2*index].slice}) begin
          node[index] = node[2*index+1];
        end else begin
          node[index] = node[2*index];
        end
      end
    end
    return node[0];
  endfunction

  assign corrected_pick = pick_report(report_q, 1'b0);
  assign uncorrectable_pick = pick_report(report_q, 1'b1);

  // Clear the sticky status on a write of 1 while it is set, and the first-error log on any write of 1
  assign ecc_log_clear = access.write && is_register(access.write_addr, REG_ECC_STATUS)
      && access.write_bits[ECC_STATUS_UNCORRECTABLE];
  assign ecc_status_clear = ecc_log_clear && ecc_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_uncorrectable <= 1'b0;
      ecc_rebuild <= 1'b0;
    end else begin
      ecc_uncorrectable <= (ecc_uncorrectable && !ecc_status_clear) || sticky_found;
      ecc_rebuild <= ecc_status_clear;
    end
  end

  assign ecc_ctl.inhibit = ecc_uncorrectable;
  assign ecc_ctl.rebuild_all = ecc_rebuild;

  // Register the counts, the picks and the clears that meet them
  // The clears are delayed with the counts, so that a report and a clear written in one cycle still meet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_step_q <= '0;
      corrected_pick_q.idle <= 1'b1;
      uncorrectable_pick_q.idle <= 1'b1;
      ecc_clear_all_q <= 1'b0;
      ecc_clear_one_q <= 1'b0;
      ecc_log_clear_q <= 1'b0;
    end else begin
      ecc_step_q <= ecc_step;
      corrected_pick_q <= corrected_pick;
      uncorrectable_pick_q <= uncorrectable_pick;
      ecc_clear_all_q <= count.clear_all;
      ecc_clear_one_q <= count.clear_one;
      ecc_log_clear_q <= ecc_log_clear;
    end
  end

  always_ff @(posedge clk) begin
    ecc_clear_unit_q  <= count.clear_unit;
    ecc_clear_event_q <= count.clear_event;
  end

  // Count the errors of each memory
  for (genvar mem = 0; mem < ECC_MEMS; mem++) begin : g_ecc_mem
    for (genvar kind = 0; kind < EV_ECC_COUNT; kind++) begin : g_ecc_kind
      logic clear;

      assign clear = ecc_clear_all_q || (ecc_clear_one_q && (ecc_clear_unit_q == GROUP_UNIT_W'(mem))
                                         && (ecc_clear_event_q == 1'(kind)));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ecc_count[mem][kind] <= '0;
        end else if (clear) begin
          ecc_count[mem][kind] <= COUNTER_W'(ecc_step_q[mem][kind]);
        end else begin
          ecc_count[mem][kind] <= ecc_count[mem][kind] + COUNTER_W'(ecc_step_q[mem][kind]);
        end
      end
    end
  end

  always_comb begin
    read_count = '0;
    for (int unsigned mem = 0; mem < ECC_MEMS; mem++) begin
      for (int unsigned kind = 0; kind < EV_ECC_COUNT; kind++) begin
        if ((count.read_unit == GROUP_UNIT_W'(mem)) && (count.read_event == 1'(kind))) begin
          read_count = ecc_count[mem][kind];
        end
      end
    end
  end

  assign count.read_count = read_count;

  // Write the logs: the last corrected error, and the first uncorrectable one since the clear
  function automatic ecc_log_reg_t log_word(input ecc_mem_e mem, input logic [SLICE_W-1:0] slice,
                                            input logic set, input logic [ECC_ADDR_W-1:0] addr);
    ecc_log_reg_t word;

    word = '0;
    word.valid = 1'b1;
    word.mem = mem;
    word.set = set;
    word.slice = slice;
    word.addr = addr;
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_log <= '0;
      uncorrectable_log <= '0;
    end else begin
      if (!corrected_pick_q.idle) begin
        corrected_log <= log_word(corrected_pick_q.mem, corrected_pick_q.slice, corrected_pick_q.set,
                                  corrected_pick_q.addr);
      end
      if (ecc_log_clear_q) begin
        uncorrectable_log.valid <= 1'b0;
      end
      if (!uncorrectable_pick_q.idle && (!uncorrectable_log.valid || ecc_log_clear_q)) begin
        uncorrectable_log <= log_word(uncorrectable_pick_q.mem, uncorrectable_pick_q.slice,
                                      uncorrectable_pick_q.set, uncorrectable_pick_q.addr);
      end
    end
  end

endmodule
