# Setup and hold slack of a routed unit at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Time the routed wires where the flow extracted them
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}

# Write one line per corner and show it in the log
set corner_file $::env(REPORTS_DIR)/corner_slacks.txt
set corner_channel [open $corner_file w]
foreach corner $::env(CORNERS) {
  set line [format "%s setup %.1f hold %.1f" $corner [worst_slack -max -corner $corner] \
    [worst_slack -min -corner $corner]]
  puts $corner_channel $line
  puts "corner slacks: $line"
}
close $corner_channel
