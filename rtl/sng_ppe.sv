// Programmable priority encoder

module sng_ppe #(
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] request,
    input  logic [PTR_W-1:0] pointer,
    output logic [WIDTH-1:0] grant
);

  logic [WIDTH-1:0] upper_mask;
  logic [WIDTH-1:0] upper;
  logic [WIDTH-1:0] upper_first;
  logic [WIDTH-1:0] lower_first;

  // Mask off requests below the pointer
  always_comb begin
    for (int unsigned k = 0; k < WIDTH; k++) begin
      upper_mask[k] = (k >= int'(pointer));
    end
  end

  assign upper = request & upper_mask;

  // Pick the lowest request at or above the pointer, else the lowest overall
  assign upper_first = upper & (~upper + 1'b1);
  assign lower_first = request & (~request + 1'b1);
  assign grant = (|upper) ? upper_first : lower_first;

endmodule
