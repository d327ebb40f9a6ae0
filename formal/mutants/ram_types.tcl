# Memory cells typed by size

yosys -import

# Give every memory size its own black box, because the hierarchy pass would resize every cell of one
# parameterized box to the ports of its first size
set ports {
  sng_ram_1rw {{input clk 1} {input en 1} {input we 1} {input addr A} {input wr_data W} {output rd_data W}}
  sng_ram_1rw_tree {{input clk 1} {input rst_n 1} {input en 1} {input we 1} {input clear 1} {input addr A}
    {input wr_data W} {output rd_data W}}
  sng_ram_1r1w {{input clk 1} {input rd_en 1} {input rd_addr A} {output rd_data W} {input wr_en 1}
    {input wr_addr A} {input wr_data W}}
}
set boxes ""
set retype {}

foreach type [dict keys $ports] {
  foreach path [split [tee -q -s result.string select -list t:$type] "\n"] {
    if {$path eq ""} {
      continue
    }
    set slash [string first "/" $path]
    set module [string range $path 0 [expr {$slash - 1}]]
    set cell [string range $path [expr {$slash + 1}] end]
    set depth [rtlil::get_param -uint $module $cell DEPTH]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set addr_width [rtlil::get_param -uint $module $cell ADDR_W]
    set name ${type}_${depth}x${width}
    if {[dict exists $retype $name]} {
      continue
    }
    dict set retype $name [list $type $depth $width]

    # Declare the box of this size
    set declared {}
    foreach port [dict get $ports $type] {
      lassign $port direction port_name size
      set bits [dict get [dict create 1 1 A $addr_width W $width] $size]
      lappend declared "$direction \[[expr {$bits - 1}]:0\] $port_name"
    }
    append boxes "module $name ([join $declared {, }]);\nendmodule\n"
  }
}

# Read the boxes and move every cell to the box of its size
set handle [open ram_types.v w]
puts -nonewline $handle $boxes
close $handle
read_verilog -lib ram_types.v
file delete ram_types.v

dict for {name values} $retype {
  lassign $values type depth width
  select -set sized t:$type r:DEPTH=$depth %i r:WIDTH=$width %i
  chtype -set $name @sized
  setparam -unset DEPTH -unset WIDTH -unset ADDR_W @sized
}
