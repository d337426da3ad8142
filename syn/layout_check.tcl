# Sign-off figures of a routed layout at both corners, run through the flow's
# `run` target so that its scripts and variables are at hand

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Routed nets
# A signal net with two or more pins needs wires unless its pins abut.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" && ![$net isConnectedByAbutment] } {
    incr unrouted
    if { $unrouted <= 20 } {
      puts "unrouted: [$net getName]"
    }
  }
}

# Cells and utilization, without fillers and tap cells
set cells 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW BLOCK} } {
    incr cells
    set area [expr {$area + [$master getWidth] * [$master getHeight]}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
set dbu [$block getDbUnitsPerMicron]
puts "design: [$block getName]"
puts "cells: $cells"
puts "area: [format %.1f [expr {$area / double($dbu * $dbu)}]]"
puts "utilization: [format %.1f [expr {100.0 * $area / $core_area}]]"
puts "signal nets: $signal_nets"
puts "unrouted nets: $unrouted"

# Timing at each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -digits 1
  report_checks -path_delay min -scenes $corner -group_path_count 5 -digits 1
  puts "$corner setup slack: [format %.1f [sta::worst_slack -scene $corner -max]]"
  puts "$corner hold slack: [format %.1f [sta::worst_slack -scene $corner -min]]"
}
