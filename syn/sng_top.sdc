# Sunangelo-INAV timing constraints

set clock_period 3125

# Port budgets against the neighbouring units and blocks
set input_delay_max 1000
set input_delay_min 40
set output_delay_max 1000
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports clk]

# Cover jitter and the skew between this block's tree and its neighbours
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Time every port from the clock at one register of this block, because the neighbour's register is a leaf of the
# same tree. The arrival at that pin follows each corner, which the one latency of a virtual clock cannot: its
# early value came from the fast corner and its late value from the slow one, so inputs came early at the slow
# corner, outputs were captured late at the fast one, and a path from port to port lost the spread between them.
set neighbour_clock_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set data_inputs [all_inputs -no_clocks]

# Leave a third of the period to the sender and the receiver of every port
set_input_delay -max $input_delay_max -clock clk -reference_pin $neighbour_clock_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $neighbour_clock_pin [all_outputs]

# Assume a register straight behind every input and a 20 ps hold need at every receiver
set_input_delay -min $input_delay_min -clock clk -reference_pin $neighbour_clock_pin -add_delay $data_inputs
set_output_delay -min $output_delay_min -clock clk -reference_pin $neighbour_clock_pin -add_delay [all_outputs]
