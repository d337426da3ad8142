# Slow-corner timing of a synthesized netlist, ideal clock and no wires

foreach lib $::env(JMD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(JMD_NETLIST)
link_design $::env(JMD_DESIGN)
read_sdc $::env(JMD_SDC)

# Until placement the reset port drives every flip-flop without a buffer
# tree, so its paths are left out here. Only data pins are timed.
set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}

puts "design: $::env(JMD_DESIGN)"

# Size, without the black boxes of the glue run
set cells [get_cells -quiet -filter {ref_name !~ jmd_*} *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
}
puts "cells: [llength $cells]"
puts "macros: [llength [get_cells -quiet -filter {ref_name =~ fake*} *]]"
puts "area: [format %.1f $area]"

# Setup
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} -digits 1
report_tns -digits 1

proc worst_path { args } {
  set path [lindex [find_timing_paths -path_delay max {*}$args] 0]
  if { $path eq {} } {
    return "none"
  }
  return "[format %.1f [get_property $path slack]]\
    [get_full_name [get_property $path startpoint]] -> [get_full_name [get_property $path endpoint]]"
}

puts "worst path: [worst_path]"

# Port paths, worst bit of each port
# A port path with little slack holds logic that the neighbour's budget does
# not expect, so syn/ports.py checks the two sides of every connection
# together.
set names {}
foreach port [concat [all_inputs] [all_outputs]] {
  lappend names [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
}
foreach name [lsort -unique $names] {
  if { $name in {i_clk i_rst_n} } {
    continue
  }
  set ports [get_ports $name]
  set from_to [expr {[get_property [lindex $ports 0] direction] eq "input" ? "-from" : "-to"}]
  puts "port: $name [lindex [worst_path $from_to $ports] 0]"
}

# Feedthroughs, worst path of each input and output pair
# Such a path passes the unit without a register, so the budgets of its two
# ports do not describe it. syn/ports.py fails it where it meets another unit.
set inputs {}
set outputs {}
foreach name [lsort -unique $names] {
  if { $name in {i_clk i_rst_n} } {
    continue
  }
  if { [get_property [lindex [get_ports $name] 0] direction] eq "input" } {
    lappend inputs $name
  } else {
    lappend outputs $name
  }
}
# The structural fan-in of each output names the inputs that can reach it,
# so only those pairs are searched for a timing path.
set feedthroughs 0
foreach out $outputs {
  set reached {}
  foreach pin [get_fanin -to [get_ports $out] -startpoints_only -flat] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $pin] {}]
    if { $name in $inputs } {
      lappend reached $name
    }
  }
  foreach in [lsort -unique $reached] {
    set path [lindex [find_timing_paths -path_delay max -from [get_ports $in] -to [get_ports $out]] 0]
    if { $path ne {} } {
      puts "feedthrough: $in $out [format %.1f [get_property $path slack]]"
      incr feedthroughs
    }
  }
}
puts "feedthroughs: $feedthroughs"
