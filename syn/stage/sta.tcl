# Setup timing of the synthesized stage at the slow corner, ideal clock and no
# wire load. STA_LIBS and STA_NETLIST come from run.sh.
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design jmd_level
read_sdc $::env(STA_SDC)

report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -digits 1 -format end
report_tns -digits 1
report_worst_slack -max -digits 1
puts "cells: [llength [get_cells *]]"
puts "registers: [llength [all_registers]]"
exit
