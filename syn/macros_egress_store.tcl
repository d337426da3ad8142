# Macro placement of jmd_egress_store
# The four word RAMs stand in two columns against the left and right edges of
# the core, the right column mirrored, so every macro's pin edge faces the
# standard cells in the middle and the write and read buses cross only that
# channel. The placer left narrow channels between macros that the power grid
# could not repair.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr { double([$core xMin]) / $dbu }]
set core_ly [expr { double([$core yMin]) / $dbu }]
set core_ux [expr { double([$core xMax]) / $dbu }]
set core_uy [expr { double([$core yMax]) / $dbu }]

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

# Column places in the order bank 0 to 3
set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
set right_x [expr { $core_ux - $width }]
set top_y [expr { $core_uy - $height }]
set places [list \
  [list $core_lx $core_ly R0] \
  [list $core_lx $top_y R0] \
  [list $right_x $core_ly MY] \
  [list $right_x $top_y MY]]

foreach name $macros place $places {
  lassign $place x y orientation
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
