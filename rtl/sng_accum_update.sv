// Accumulator row update

module sng_accum_update
  import sng_pkg::*;
  import sng_bank_pkg::*;
(
    // The bank has already used the basket to address the row
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_op_t             op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  acc_row_t             row_in,
    input  logic     [SLOTS-1:0] mask_in,
    input  logic                 touched_in,
    input  logic                 rebuilding_in,
    output acc_row_t             row_out,
    output logic     [SLOTS-1:0] mask_out,
    output logic     [SLOTS-1:0] pending_out,
    output logic                 touched_out,
    output logic                 rebuilding_out
);

  logic [     ACC_W-1:0] bid_sum;
  logic [     ACC_W-1:0] bid_carry;
  logic [     ACC_W-1:0] ask_sum;
  logic [     ACC_W-1:0] ask_carry;
  logic                  accumulate;
  logic                  etf_overwrite;
  logic                  slot_update;
  logic [SLOT_CNT_W-1:0] slot_count;

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_bid_merge (
      .sum_in   (row_in.nav_bid_sum),
      .carry_in (row_in.nav_bid_carry),
      .addend   (op.d_nav_bid),
      .sum_out  (bid_sum),
      .carry_out(bid_carry)
  );

  sng_csa_merge #(
      .WIDTH(ACC_W)
  ) u_ask_merge (
      .sum_in   (row_in.nav_ask_sum),
      .carry_in (row_in.nav_ask_carry),
      .addend   (op.d_nav_ask),
      .sum_out  (ask_sum),
      .carry_out(ask_carry)
  );

  assign accumulate = (op.op == OP_UPDATE) || (op.op == OP_FIX);

  // Corrections overwrite the ETF fields only while no walk has touched the basket
  assign etf_overwrite = op.etf_write && ((op.op == OP_UPDATE) || ((op.op == OP_FIX) && !touched_in));

  assign slot_update = (op.op == OP_UPDATE) && (op.order.spec || (op.kind == UPD_UNDO));

  // Count un-undone contributions, restarting when the mask bit is first set
  always_comb begin
    slot_count = mask_in[op.order.slot] ? row_in.slot_count[op.order.slot] : '0;
    if (op.slot_first && op.kind == UPD_UNDO) begin
      slot_count = slot_count - 1'b1;
    end else if (op.slot_first && op.kind == UPD_TICK) begin
      slot_count = slot_count + 1'b1;
    end
  end

  // Apply the access
  always_comb begin
    row_out        = row_in;
    mask_out       = mask_in;
    touched_out    = touched_in;
    rebuilding_out = rebuilding_in;

    if (accumulate) begin
      row_out.nav_bid_sum   = bid_sum;
      row_out.nav_bid_carry = bid_carry;
      row_out.nav_ask_sum   = ask_sum;
      row_out.nav_ask_carry = ask_carry;
      row_out.coverage      = row_in.coverage + op.d_coverage;
      row_out.bad_critical  = row_in.bad_critical + op.d_bad_critical;
    end

    if (etf_overwrite) begin
      row_out.etf_scaled_bid = op.etf_scaled_bid;
      row_out.etf_scaled_ask = op.etf_scaled_ask;
      row_out.etf_raw_bid    = op.etf_raw_bid;
      row_out.etf_raw_ask    = op.etf_raw_ask;
    end

    if (slot_update) begin
      row_out.slot_count[op.order.slot] = slot_count;
      mask_out[op.order.slot]           = 1'b1;
    end

    unique case (op.op)
      OP_UPDATE: begin
        touched_out = 1'b1;
      end
      OP_FIX: begin
        if (op.rebuild_clear) begin
          rebuilding_out = 1'b0;
        end
      end
      OP_READ_UNTOUCH: begin
        touched_out = 1'b0;
      end
      OP_INIT: begin
        row_out              = '0;
        row_out.nav_bid_sum  = op.d_nav_bid;
        row_out.nav_ask_sum  = op.d_nav_ask;
        row_out.bad_critical = op.d_bad_critical;
        mask_out             = '0;
        touched_out          = 1'b1;
        rebuilding_out       = op.rebuilding;
      end
      OP_SET_REBUILD: begin
        rebuilding_out = op.rebuilding;
      end
      default: begin
      end
    endcase
  end

  // Flag slots whose contributions are not all undone
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pending_out[slot] = mask_out[slot] && (row_out.slot_count[slot] != '0);
    end
  end

endmodule
