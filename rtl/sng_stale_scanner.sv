// Staleness scanner, time base and channel gap epochs

module sng_stale_scanner
  import sng_pkg::*;
#(
    parameter int unsigned LEGS = LEGS_PER_SLICE
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic [      15:0] time_prescale,
    output logic [TIME_W-1:0] now,

    // Scan position
    output logic [LEG_W-1:0] scan_leg,
    input  logic             advance,

    // Gap sweeps
    input  logic                     gap_sweep,
    input  logic [SWEEP_TOKEN_W-1:0] gap_token,
    input  logic                     settled,
    output logic                     sweep_active,
    output logic                     sweep_done,
    output logic [SWEEP_TOKEN_W-1:0] sweep_token,

    // Copy of the channel gap epochs
    input  logic                   stamp_valid,
    input  logic [    GCHAN_W-1:0] stamp_channel,
    input  logic [GAP_EPOCH_W-1:0] stamp_epoch,
    input  logic                   note_valid,
    input  logic [    GCHAN_W-1:0] note_channel,
    input  logic [GAP_EPOCH_W-1:0] note_epoch,
    input  logic [    GCHAN_W-1:0] read_channel,
    output logic [GAP_EPOCH_W-1:0] read_epoch
);

  localparam int unsigned SWEEP_W = $clog2(LEGS + 1);

  logic [             15:0]                  prescale_q;
  logic [       TIME_W-1:0]                  now_q;
  logic [        LEG_W-1:0]                  leg_q;
  logic                                      active_q;
  logic [SWEEP_TOKEN_W-1:0]                  active_token_q;
  logic [      SWEEP_W-1:0]                  remaining_q;
  logic                                      done_q;
  logic [SWEEP_TOKEN_W-1:0]                  done_token_q;
  logic [    GCHANNELS-1:0][GAP_EPOCH_W-1:0] epoch_q;
  logic                                      start;
  logic                                      stamp_newer;

  assign now          = now_q;
  assign scan_leg     = leg_q;
  assign sweep_active = active_q;
  assign sweep_done   = done_q && !active_q;
  assign sweep_token  = done_token_q;
  assign read_epoch   = epoch_q[read_channel];

  // Advance the time base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q <= '0;
      now_q      <= '0;
    end else if (prescale_q >= time_prescale) begin
      prescale_q <= '0;
      now_q      <= now_q + 1'b1;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // Step through the legs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leg_q <= '0;
    end else if (advance) begin
      leg_q <= (leg_q == LEG_W'(LEGS - 1)) ? '0 : leg_q + 1'b1;
    end
  end

  // Start a sweep for every new gap token, restarting one in progress
  always_comb begin
    start = 1'b0;
    if (enable && gap_sweep) begin
      if (active_q) begin
        start = gap_token != active_token_q;
      end else begin
        start = !done_q || gap_token != done_token_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      active_token_q <= '0;
      remaining_q    <= '0;
      done_q         <= 1'b0;
      done_token_q   <= '0;
    end else if (start) begin
      active_q       <= 1'b1;
      active_token_q <= gap_token;
      remaining_q    <= SWEEP_W'(LEGS);
    end else if (active_q) begin
      if (advance && remaining_q != '0) begin
        remaining_q <= remaining_q - 1'b1;
      end
      if (remaining_q == '0 && settled) begin
        active_q     <= 1'b0;
        done_q       <= 1'b1;
        done_token_q <= active_token_q;
      end
    end
  end

  // Keep the newest gap epoch seen for each channel. Record stamps can lag a broadcast note, so a stamp
  // only moves the copy forward, compared modulo 2^16.
  assign stamp_newer = $signed(stamp_epoch - epoch_q[stamp_channel]) > 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      if (stamp_valid && stamp_newer) begin
        epoch_q[stamp_channel] <= stamp_epoch;
      end
      if (note_valid) begin
        epoch_q[note_channel] <= note_epoch;
      end
    end
  end

endmodule
