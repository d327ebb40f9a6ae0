// Scrubber weight swap

module sng_scrub_swap
  import sng_pkg::*;
#(
    parameter bit SHADOW_EN = 1'b1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic                  swap_start,
          sng_scrub_swap_if.swap swap,
          sng_wset_if.ctl        wset
);

  logic               swap_active_q;
  logic               swapping_q;
  logic               flipped_q;
  logic [BASKETS-1:0] set_sel_q;
  logic               basket_sel_q;
  logic               last_basket;

  assign last_basket = swap.basket == BASKET_W'(BASKETS - 1);

  // Follow the passes of a swap, flipping each basket's set once its pass has opened
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_active_q <= 1'b0;
      swapping_q    <= 1'b0;
      flipped_q     <= 1'b0;
      set_sel_q     <= '0;
      basket_sel_q  <= 1'b0;
    end else begin
      if (SHADOW_EN && swap_start && init_done) begin
        swap_active_q <= 1'b1;
      end

      if (swap.run_swap) begin
        swapping_q   <= 1'b1;
        flipped_q    <= 1'b0;
        basket_sel_q <= set_sel_q[0];
      end else if (swap.run_scrub) begin
        swapping_q   <= 1'b0;
        basket_sel_q <= set_sel_q[swap.next];
      end

      if (swap.opened && swapping_q && !flipped_q) begin
        set_sel_q[swap.basket] <= !set_sel_q[swap.basket];
        basket_sel_q           <= !basket_sel_q;
        flipped_q              <= 1'b1;
      end

      // End the swap after the last basket, or move on to the next
      if (swap.step && swapping_q) begin
        if (last_basket) begin
          swap_active_q <= 1'b0;
          swapping_q    <= 1'b0;
        end else begin
          basket_sel_q <= set_sel_q[swap.basket+1'b1];
          flipped_q    <= 1'b0;
        end
      end
    end
  end

  // Read the new set from the open onwards, before the basket's bit has flipped
  // The basket's set bit is kept in basket_sel_q, loaded with each new basket, to keep the 1,024-way select of
  // set_sel_q off the paths through the memories.
  assign swap.set = SHADOW_EN ? (basket_sel_q ^ (swapping_q && !flipped_q)) : 1'b0;

  assign swap.active = swap_active_q;
  assign swap.swapping = swapping_q;

  // Drive the weight-set bits
  if (SHADOW_EN) begin : g_shadow
    assign wset.set_sel     = set_sel_q;
    assign wset.swap_active = swap_active_q;
  end else begin : g_single
    assign wset.set_sel     = '0;
    assign wset.swap_active = 1'b0;
  end

endmodule
