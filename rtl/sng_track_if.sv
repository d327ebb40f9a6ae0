// Tracker and frame controller link

interface sng_track_if
  import sng_frame_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  track_to_ctl_t frames;
  ctl_to_track_t slots;

  modport tracker(output frames, input slots);

  modport ctl(input frames, output slots);

endinterface
