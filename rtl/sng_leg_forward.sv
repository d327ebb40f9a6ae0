// Leg pipeline forwarding

module sng_leg_forward
  import sng_pkg::*;
  import sng_leg_state_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operation that enters the read stage at this edge
    input logic             issue_load,
    input logic [LEG_W-1:0] issue_leg,

    input logic         read_valid,
    input read_stage_t  read_stage,
    input logic         write_valid,
    input write_stage_t write_stage,

    // Buffered entry of the leg, and the stored word as read
    input logic                   stage_hit,
    input logic      [SPEC_W-1:0] stage_index,
    input leg_word_t              entry_word,
    input leg_word_t              ram_word,
    input leg_word_t              ram_fixed,

    output logic                   same_leg,
    output logic                   forward_mem,
    output logic                   forward_entry,
    output logic                   last_hit,
    output leg_word_t              committed,
    output leg_word_t              committed_fixed,
    output logic                   rec_hit,
    output logic      [SPEC_W-1:0] rec_index,
    output leg_word_t              base,
    output leg_word_t              prior
);

  logic                  last_valid_q;
  logic      [LEG_W-1:0] last_leg_q;
  leg_word_t             last_word_q;
  logic                  last_write;
  logic      [LEG_W-1:0] write_leg_next;
  logic      [LEG_W-1:0] last_leg_next;
  logic                  same_leg_q;
  logic                  last_same_q;
  logic                  unused;

  assign unused         = ^{read_stage, write_stage};

  // Compare the legs of the stages a cycle ahead, so that each forward select is a register. The write
  // stage takes the read stage's operation whenever one is there, and it keeps it through a hold.
  assign last_write     = write_valid && write_stage.mem_write;
  assign write_leg_next = read_valid ? read_stage.leg : write_stage.leg;
  assign last_leg_next  = last_write ? write_stage.leg : last_leg_q;

  always_ff @(posedge clk) begin
    if (issue_load) begin
      same_leg_q  <= issue_leg == write_leg_next;
      last_same_q <= issue_leg == last_leg_next;
    end else begin
      same_leg_q  <= read_valid || same_leg_q;
      last_same_q <= last_write ? same_leg_q : last_same_q;
    end
  end

  // Pick the newest copy of the leg. The memory returns old data for a read that meets a write, so an
  // operation that follows another on its leg takes the word from the write stage or the last write.
  assign same_leg        = same_leg_q;
  assign forward_mem     = write_valid && write_stage.mem_write && same_leg_q;
  assign forward_entry   = write_valid && write_stage.entry_write && same_leg_q;
  assign last_hit        = last_valid_q && last_same_q;
  assign committed       = forward_mem ? write_stage.next : (last_hit ? last_word_q : ram_word);
  assign committed_fixed = forward_mem ? write_stage.next : (last_hit ? last_word_q : ram_fixed);
  assign rec_hit         = forward_entry || stage_hit;
  assign rec_index       = forward_entry ? write_stage.entry : stage_index;

  always_comb begin
    base  = committed;
    prior = committed;
    case (read_stage.op)
      OP_RECORD: begin
        if (forward_entry) begin
          base = write_stage.next;
        end else if (stage_hit) begin
          base = entry_word;
        end
        prior = base;
      end
      OP_COMMIT: begin
        base  = entry_word;
        prior = entry_word;
      end
      OP_UNDO: begin
        prior = entry_word;
      end
      default: begin
      end
    endcase
  end

  // Remember the last memory write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= last_write;
    end
  end

  always_ff @(posedge clk) begin
    if (last_write) begin
      last_leg_q  <= write_stage.leg;
      last_word_q <= write_stage.next;
    end
  end

endmodule
