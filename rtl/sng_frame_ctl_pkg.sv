// Sequencer and frame controller private types

package sng_frame_ctl_pkg;

  import sng_pkg::*;

  localparam int unsigned TAG_FRAMES = 1 << TAG_FRAME_W;
  localparam int unsigned TAGS = LANES * TAG_FRAMES;
  localparam int unsigned VERDICT_TABLE = 2 * LANE_FIFO_DEPTH;
  localparam int unsigned VERDICT_TABLE_W = $clog2(VERDICT_TABLE);
  localparam int unsigned LANES_PER_VENUE = LANES / VENUES;
  localparam int unsigned EPOCH_PERIOD = 32;
  localparam int unsigned SLICE_QUEUE_DEPTH = 4;
  localparam int unsigned HOLD_W = 16;

  // Slot taken by a venue, reported the cycle after the take with any verdict of that cycle
  typedef struct packed {
    logic               valid;
    logic [LANE_W-1:0]  lane;
    logic [FRAME_W-1:0] frame;
    logic [SLOT_W-1:0]  slot;
    logic               verdict;
    logic               kill;
  } slot_take_t;

  // Sequencer events towards the frame controller
  typedef struct packed {
    logic [LANES-1:0]              open;
    logic [LANES-1:0][FRAME_W-1:0] open_frame;
    logic [LANES-1:0]              open_verdict;
    logic [LANES-1:0]              open_kill;
    logic [LANES-1:0]              close;
    logic [LANES-1:0][FRAME_W-1:0] close_frame;
    slot_take_t [VENUES-1:0]       take;
    logic                          gap;
  } track_to_ctl_t;

  // Frame controller state seen by the sequencer
  typedef struct packed {
    logic [LANES-1:0][TAG_FRAMES-1:0] tag_busy;
    logic [VENUES-1:0]                offer_valid;
    logic [VENUES-1:0][SLOT_W-1:0]    offer_slot;
  } ctl_to_track_t;

  // Channel word of the channel table
  localparam int unsigned CHAN_WORD_SYNC = 80;
  localparam int unsigned CHAN_WORD_OWNED = 81;

  typedef struct packed {
    logic [SEQ_W-1:0]       committed;
    logic [SEQ_W-1:0]       speculative;
    logic                   owned;
    logic [LANE_W-1:0]      owner_lane;
    logic [FRAME_W-1:0]     owner_frame;
    logic                   synced;
    logic [GAP_EPOCH_W-1:0] gap_epoch;
  } chan_state_t;

endpackage
