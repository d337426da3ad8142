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

# Port paths
# A port path with little slack holds logic that the neighbour's own budget
# does not expect, so the two are checked together in the report.
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
puts "worst path: [worst_path]"
puts "input path: [worst_path -from $data_inputs]"
puts "output path: [worst_path -to [all_outputs]]"
