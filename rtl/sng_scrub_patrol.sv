// Scrubber table patrol

module sng_scrub_patrol
  import sng_pkg::*;
  import sng_scrub_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             init_done,
    input logic                      [15:0] interval,
          sng_scrub_patrol_if.patrol        patrol
);

  localparam int unsigned WEIGHT_SETS = 2;
  localparam int unsigned SETS = SHADOW_EN ? WEIGHT_SETS : 1;
  localparam int unsigned BASKET_WORD_W = SCRUB_BASKET_CODE_W;
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned PATROL_WAIT_W = $clog2(PATROL_WAIT + 1);

  // Patrol every list entry and basket word of both sets
  typedef enum logic [1:0] {
    PATROL_IDLE,
    PATROL_READ,
    PATROL_ANSWER,
    PATROL_WRITE
  } patrol_e;

  patrol_e                     patrol_q;
  logic    [   INTERVAL_W-1:0] patrol_timer_q;
  logic                        patrol_due_q;
  logic    [PATROL_WAIT_W-1:0] patrol_wait_q;
  logic                        patrol_basket_q;
  logic    [              0:0] patrol_set_q;
  logic    [ SCRUB_ADDR_W-1:0] patrol_addr_q;
  logic    [BASKET_WORD_W-1:0] patrol_code_q;
  logic                        patrol_dirty_q;
  logic                        patrol_want;
  logic                        patrol_force;
  logic                        patrol_issue;
  logic                        patrol_writing;
  logic                        patrol_last_addr;

  assign patrol_want = (patrol_q == PATROL_READ) || (patrol_q == PATROL_WRITE);
  assign patrol_force = patrol_want && (patrol_wait_q == PATROL_WAIT_W'(PATROL_WAIT));
  assign patrol_writing = patrol_q == PATROL_WRITE;

  assign patrol_issue = init_done && patrol_want && (patrol.free || patrol_force) &&
      !(patrol_writing && patrol_dirty_q);

  assign patrol.issue = patrol_issue;
  assign patrol.forced = patrol_force;
  assign patrol.writing = patrol_writing;
  assign patrol.basket = patrol_basket_q;
  assign patrol.set = patrol_set_q;
  assign patrol.addr = patrol_addr_q;
  assign patrol.code = patrol_code_q;

  // Run the patrol, one row at a time
  assign patrol_last_addr = patrol_basket_q ? (patrol_addr_q[BASKET_W-1:0] == '1) :
      (patrol_addr_q == SCRUB_ADDR_W'(SCRUB_ENTRIES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patrol_q        <= PATROL_IDLE;
      patrol_timer_q  <= '0;
      patrol_due_q    <= 1'b0;
      patrol_wait_q   <= '0;
      patrol_basket_q <= 1'b0;
      patrol_set_q    <= '0;
      patrol_addr_q   <= '0;
      patrol_dirty_q  <= 1'b0;
    end else begin
      if (patrol_want && !patrol_issue) begin
        patrol_wait_q <= patrol_wait_q + 1'b1;
      end else begin
        patrol_wait_q <= '0;
      end

      if ((patrol_q == PATROL_ANSWER) || (patrol_q == PATROL_WRITE)) begin
        patrol_dirty_q <= patrol_dirty_q || patrol.host_write;
      end

      unique case (patrol_q)
        PATROL_IDLE: begin
          if (patrol_due_q) begin
            patrol_due_q <= 1'b0;
            patrol_q     <= PATROL_READ;
          end
        end

        PATROL_READ: begin
          if (patrol_issue) begin
            patrol_dirty_q <= 1'b0;
            patrol_q       <= PATROL_ANSWER;
          end
        end

        // Write back a corrected word unless a newer write reached the row
        PATROL_ANSWER: begin
          if (patrol.arrive) begin
            patrol_code_q <= patrol.fixed;
            patrol_q      <= patrol.corrected ? PATROL_WRITE : PATROL_IDLE;
          end
        end

        default: begin
          if (patrol_issue || patrol_dirty_q) begin
            patrol_q <= PATROL_IDLE;
          end
        end
      endcase

      // Step to the next row, the lists of both sets and then their basket words
      if (((patrol_q == PATROL_ANSWER) && patrol.arrive && !patrol.corrected) ||
          ((patrol_q == PATROL_WRITE) && (patrol_issue || patrol_dirty_q))) begin
        patrol_addr_q <= patrol_addr_q + 1'b1;
        if (patrol_last_addr) begin
          patrol_addr_q <= '0;
          patrol_set_q  <= patrol_set_q + 1'b1;
          if (32'(patrol_set_q) == SETS - 1) begin
            patrol_set_q    <= '0;
            patrol_basket_q <= !patrol_basket_q;
          end
        end
      end

      // Start a row every interval, or as soon as the last one is done when that takes longer
      if (init_done && (interval != '0)) begin
        patrol_timer_q <= patrol_timer_q + 1'b1;
        if (patrol_timer_q + 1'b1 >= interval) begin
          patrol_timer_q <= '0;
          patrol_due_q   <= 1'b1;
        end
      end else begin
        patrol_timer_q <= '0;
        patrol_due_q   <= 1'b0;
      end
    end
  end

endmodule
