// Leg walk request builder

module sng_leg_walk_build
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pass_open,
    input logic         [ PASS_W-1:0] pass,
    input logic                       write_valid,
    input write_stage_t               write_stage,
    input logic                       stage_walked,
    input logic         [EPOCH_W-1:0] epoch,

    output logic                     push,
    output walk_slot_t               push_slot,
    output logic       [EPOCH_W-1:0] push_epoch,
    output logic                     pending_valid,
    output logic                     free_valid
);

  logic              pass_open_q;
  logic [PASS_W-1:0] pass_q;
  logic              pass_same;
  logic              cursor_valid_q;
  logic [ LEG_W-1:0] cursor_q;
  logic              read_done;
  logic              marked;
  logic signed [PRICE_W-1:0] etf_bid;
  logic signed [PRICE_W-1:0] etf_ask;
  logic              unused;

  assign unused = ^write_stage;

  // Follow the scrub pass. A read moves the cursor in the write stage, where walks are formed too, so
  // a walk is marked exactly when its operation left the pipeline after the read of its leg.
  assign pass_same = pass_open && pass_open_q && pass == pass_q;
  assign read_done = write_valid && write_stage.op == OP_READ && !write_stage.read_bad;
  assign marked = pass_same && cursor_valid_q && write_stage.leg <= cursor_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_open_q    <= 1'b0;
      pass_q         <= '0;
      cursor_valid_q <= 1'b0;
      cursor_q       <= '0;
    end else begin
      pass_open_q <= pass_open;
      pass_q      <= pass;
      if (!pass_same) begin
        cursor_valid_q <= 1'b0;
        cursor_q       <= '0;
      end else if (read_done && (!cursor_valid_q || write_stage.leg > cursor_q)) begin
        cursor_valid_q <= 1'b1;
        cursor_q       <= write_stage.leg;
      end
    end
  end

  // Leave the buffer or wait for the undo walk to be taken
  assign pending_valid = write_valid && write_stage.op == OP_UNDO && write_stage.walk &&
      write_stage.kind == WALK_UNDO;
  assign free_valid = write_valid && (write_stage.op == OP_COMMIT || write_stage.op == OP_UNDO) &&
      !pending_valid;

  // Carry effective prices to the ETF entry, 0 for a leg without a price. This subtraction and those of the
  // price changes sit after the write stage register, away from the read stage compares.
  assign etf_bid = write_stage.next.has_price ? write_stage.next.bid - write_stage.basis : '0;
  assign etf_ask = write_stage.next.has_price ? write_stage.next.ask - write_stage.basis : '0;

  // Build the walk request
  assign push = write_valid && write_stage.walk;

  always_comb begin
    push_epoch = (write_stage.kind == WALK_TICK) ? write_stage.order.epoch : epoch;
    push_slot = '0;
    push_slot.walk.kind = write_stage.kind;
    push_slot.walk.leg = write_stage.leg;
    push_slot.walk.list = write_stage.list;
    push_slot.walk.d_bid = write_stage.bid_later - write_stage.bid_earlier;
    push_slot.walk.d_ask = write_stage.ask_later - write_stage.ask_earlier;
    push_slot.walk.etf_bid = etf_bid;
    push_slot.walk.etf_ask = etf_ask;
    push_slot.walk.fresh = write_stage.change;
    // Count a leg once per slot in the banks: on its first walk under the entry, and on its undo
    push_slot.walk.slot_first  = (write_stage.kind == WALK_UNDO) ||
        (write_stage.kind == WALK_TICK && write_stage.entry_write &&
         (write_stage.alloc || !stage_walked));
    push_slot.walk.order.epoch = push_epoch;
    push_slot.walk.mark.valid = marked;
    push_slot.walk.mark.pass = marked ? pass : '0;
    push_slot.release_entry = write_stage.kind == WALK_UNDO;
    push_slot.entry = write_stage.entry;
    case (write_stage.kind)
      WALK_TICK: begin
        push_slot.walk.order = write_stage.order;
      end
      WALK_UNDO: begin
        push_slot.walk.order.spec = 1'b1;
        push_slot.walk.order.slot = write_stage.entry_slot;
        push_slot.walk.order.tag  = write_stage.entry_tag;
      end
      default: begin
      end
    endcase
  end

endmodule
