// Event counter group

module sng_counters
  import sng_regs_pkg::*;
#(
    parameter  int unsigned UNITS   = 1,
    parameter  int unsigned EVENTS  = 1,
    localparam int unsigned UNIT_W  = (UNITS > 1) ? $clog2(UNITS) : 1,
    localparam int unsigned EVENT_W = (EVENTS > 1) ? $clog2(EVENTS) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [    UNITS-1:0][EVENTS-1:0] events,
    input  logic                             clear_all,
    input  logic                             clear_one,
    input  logic [   UNIT_W-1:0]             clear_unit,
    input  logic [  EVENT_W-1:0]             clear_event,
    input  logic [   UNIT_W-1:0]             read_unit,
    input  logic [  EVENT_W-1:0]             read_event,
    output logic [COUNTER_W-1:0]             read_count
);

  logic [UNITS-1:0][EVENTS-1:0][COUNTER_W-1:0] count;

  // Count after a clear so that no event is lost
  for (genvar unit_index = 0; unit_index < UNITS; unit_index++) begin : g_unit
    for (genvar event_index = 0; event_index < EVENTS; event_index++) begin : g_event
      logic clear;

      assign clear = clear_all || (clear_one && (clear_unit == UNIT_W'(unit_index))
                                   && (clear_event == EVENT_W'(event_index)));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count[unit_index][event_index] <= '0;
        end else if (clear) begin
          count[unit_index][event_index] <= COUNTER_W'(events[unit_index][event_index]);
        end else if (events[unit_index][event_index]) begin
          count[unit_index][event_index] <= count[unit_index][event_index] + 1'b1;
        end
      end
    end
  end

  // Select one counter for the read path
  always_comb begin
    read_count = '0;
    for (int unsigned unit_index = 0; unit_index < UNITS; unit_index++) begin
      for (int unsigned event_index = 0; event_index < EVENTS; event_index++) begin
        if ((read_unit == UNIT_W'(unit_index)) && (read_event == EVENT_W'(event_index))) begin
          read_count = count[unit_index][event_index];
        end
      end
    end
  end

endmodule
