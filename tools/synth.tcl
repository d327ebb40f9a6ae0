# Synthesis run for make synth and make synth-unit

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
file mkdir $out

# Expand file lists into sources and top parameters
proc read_list {path sources_var params_var} {
  upvar $sources_var sources
  upvar $params_var params
  set handle [open $path]
  set words [regsub -all -line {//.*$|#.*$} [read $handle] ""]
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      read_list [lindex $words $i] sources params
    } elseif {[string match -G* $word]} {
      lappend params [string range $word 2 end]
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set params {}
foreach item $::env(SYNTH_SOURCES) {
  if {[string match *.f $item]} {
    read_list $item sources params
  } else {
    lappend sources $item
  }
}

# Read cells first, macros last, so times stay in picoseconds
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}
set_dont_use -quiet $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

set options [list -top $top]
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options $sources
set_reset_inputs rst_n
set_design_rules -same_polarity -no_loops
read_sdc $::env(SYNTH_SDC)

puts "synth: building $top"
synthesize -effort $::env(SYNTH_EFFORT) -stages $out/stages
write_netlist $out/$top.v

# Write the reference for the equivalence check
file mkdir $out/ref
write_reference -findings $out/ref/findings.txt $out/ref/$top.ref.v

# Print the reports that the summary reads
puts "synth: estimate of the layout"
report_estimate -path_count 4
puts "synth: netlist timed with ideal clocks"
report_checks -path_count 3
report_results
