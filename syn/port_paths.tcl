# Port-to-port paths of a routed unit

set port_paths_file $::env(REPORTS_DIR)/port_paths.txt
file delete -force $port_paths_file

# Find the worst setup path from a data input to an output at each corner
set port_paths_lines {}
foreach corner $::env(CORNERS) {
  set path_ends [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
    -corner $corner -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    lappend port_paths_lines "$corner none"
    continue
  }
  set worst [lindex $path_ends 0]
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  lappend port_paths_lines [format "%s %.1f %s %s" $corner $slack $start $end]
}

# Write one line per corner and show it in the log
set port_paths_channel [open $port_paths_file w]
foreach line $port_paths_lines {
  puts $port_paths_channel $line
  puts "port to port: $line"
}
close $port_paths_channel
