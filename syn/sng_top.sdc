# Sunangelo-INAV timing constraints

set clock_period 3125

# Port budgets against the neighbouring units and blocks
set input_delay_max 1000
set input_delay_min 40
set output_delay_max 1000
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports clk]

# Time the ports against the neighbours' registers, which sit on the same clock tree as this block's own.
# The layout gives the virtual clock the latency of the built tree.
create_clock -name clk_neighbour -period $clock_period

# Cover jitter and the skew between this block's tree and its neighbours
set_clock_uncertainty -setup 100 [get_clocks {clk clk_neighbour}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_neighbour}]

set data_inputs [all_inputs -no_clocks]

# Leave a third of the period to the sender and the receiver of every port
set_input_delay -max $input_delay_max -clock clk_neighbour $data_inputs
set_output_delay -max $output_delay_max -clock clk_neighbour [all_outputs]

# Time the hold checks of every port from a register of this block's own tree, because the neighbour's register is
# a leaf of the same tree. The tree's arrival at that pin follows each corner, where the one latency of the virtual
# clock came from the other corner and made inputs early at the slow corner and outputs late at the fast one.
set neighbour_clock_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

# Assume a register straight behind every input and a 20 ps hold need at every receiver
set_input_delay -min $input_delay_min -clock clk -reference_pin $neighbour_clock_pin -add_delay $data_inputs
set_output_delay -min $output_delay_min -clock clk -reference_pin $neighbour_clock_pin -add_delay [all_outputs]
