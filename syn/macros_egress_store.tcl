# Macro placement of jmd_egress_store
# Each fakeram7_256x256 has its 525 signal pins on its left edge. The four
# word RAMs stand in one row along the bottom of the core, unmirrored, each
# with a channel of its own in front of its pin edge, and the pick logic sits
# above the row. Two facing columns brought all 2,100 pins into one channel,
# and global routing overflowed there.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr { double([$core xMin]) / $dbu }]
set core_ly [expr { double([$core yMin]) / $dbu }]
set core_ux [expr { double([$core xMax]) / $dbu }]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if { [llength $macros] != 4 } {
  error "expected 4 macros in [$block getName], found [llength $macros]"
}

# Channel widths
set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr { double([$master getWidth]) / $dbu }]
set channel [expr { ($core_ux - $core_lx - 4 * $width) / 4 }]
if { $channel < 10 } {
  error "core of [$block getName] too narrow for four macro channels"
}

set x [expr { $core_lx + $channel }]
foreach name $macros {
  place_macro -macro_name $name -location [list $x $core_ly] -orientation R0
  set x [expr { $x + $width + $channel }]
}
