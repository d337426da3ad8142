# Timing of the stitched reduced netlist, setup at WC and hold at BC

# Wires of the layouts
# The netlist has no wires, so setup is charged for them from the finished
# layouts. Each figure (ps) is the largest full wire of its kind over the
# parts measured by make wire-share, that is the delay of a worst port path
# with the extracted parasitics less its delay with pin loads only.
# Measured on jmd_ctx, jmd_chst_control, jmd_sqrd_load, jmd_egress_pack,
# jmd_sqrd_matrix, jmd_ingress, jmd_lvl_enumerate, jmd_lvl_metric, jmd_jobq
# and jmd_chst_qh_store: register to output and input to register
# jmd_ingress, input to output jmd_sqrd_load.
set layout_wire [dict create register_output 305.4 input_register 476.6 input_output 67.7]

set started [clock seconds]

# Libraries
# The macro libraries sit in both lists and are read for each corner.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(JMD_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

# Netlist
read_verilog $::env(JMD_NETLIST)
link_design $::env(JMD_DESIGN)

set cell_count 0
set iterator [sta::leaf_instance_iterator]
while { [$iterator has_next] } {
  set instance [$iterator next]
  if { [$instance liberty_cell] eq "NULL" } {
    error "[get_full_name $instance] ([get_property $instance ref_name]) has no liberty cell"
  }
  incr cell_count
}
$iterator finish
puts "cells: $cell_count"

# Constraints
read_sdc $::env(JMD_SDC)

# Until placement the reset port drives every flip-flop of the block without
# a buffer tree, so its paths are left out, as in synth_sta.tcl. The layouts
# time the reset input of each part once its tree is built.
set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}

# Wire margin
# A path from one part into the next meets the wire from its register to the
# output port of its part, the wire between the parts (wire_delay of the
# SDC) and the wire from the input port to the register of the next part.
# Every setup check carries this margin as clock uncertainty. A path that
# passes through a further part also meets that part's input to output wire
# and one more wire between parts, which is charged below on its own slack.
set wire_margin [expr { [dict get $layout_wire register_output] + $wire_delay
  + [dict get $layout_wire input_register] }]
set further_crossing [expr { [dict get $layout_wire input_output] + $wire_delay }]
set_clock_uncertainty -setup $wire_margin [all_clocks]
puts "wire margin: [format %.1f $wire_margin]"
puts "further crossing: [format %.1f $further_crossing]"

# Each part's layout closes hold against the min input delay of the SDC at
# its ports, so a crossing path is safe once it launches no earlier than that.
set hold_budget [expr { max([dict get $flop_input min], [dict get $macro_input min]) }]
puts "hold budget: [format %.1f $hold_budget]"

# Parts
# Synthesis flattens every unit, and only its flip-flops and macros keep the
# instance path of their part as a name prefix. The gates get numbered
# names, so a part is known by its registers. jmd_sqrd_wb and
# jmd_sqrd_operand hold no register, so their gates count as jmd_sqrd.
# A unit not listed here is one part.
set unit_parts {
  jmd_chst {u_control u_qh_store u_row_lower u_row_upper u_soft_store}
  jmd_egress {u_pack u_rsv u_pool u_chain u_store u_out}
  jmd_rot {u_operand g_mul[*].u_cmul u_sum}
  jmd_level {u_lvl.u_cancel u_lvl.u_enumerate u_lvl.u_metric u_bmrg}
  jmd_sqrd {
    u_job u_load u_rsqrt u_scalar u_ctrl u_dp.u_tag u_dp.u_matrix
    u_dp.g_row[*].g_col[*].u_lane u_dp.g_reduce[*].u_tree_r_re u_dp.g_reduce[*].u_tree_r_im
    u_dp.g_reduce[*].u_tree_n u_dp.u_accum u_dp.u_result
  }
}

# The parts of a module as one regular expression over cell names, with a
# generate index for each star. Level stages share the parts of jmd_level.
proc part_pattern { module } {
  regsub {_stage[0-9]+$} $module {} module
  if { ![dict exists $::unit_parts $module] } {
    return {}
  }
  set alternatives {}
  foreach prefix [dict get $::unit_parts $module] {
    lappend alternatives [string map {. \\. [ \\[ ] \\] * {[0-9]+}} $prefix]
  }
  return "^([join $alternatives |])\\."
}

proc children { instance } {
  set found {}
  set iterator [$instance child_iterator]
  while { [$iterator has_next] } {
    lappend found [$iterator next]
  }
  $iterator finish
  return $found
}

# Units are the hierarchical instances of the top and the leaf cells of the
# top are its glue. The netlist of a single unit is one scope of its own.
set top [sta::top_instance]
set units {}
set glue_cells {}
foreach instance [children $top] {
  if { [$instance is_leaf] } {
    lappend glue_cells $instance
  } else {
    lappend units $instance
  }
}
set scopes [expr { [llength $units] > 0 ? $units : [list $top] }]
puts "units: [llength $units]"

proc scope_prefix { scope } {
  return [expr { $scope eq $::top ? {} : "[get_full_name $scope]/" }]
}

# Registers of every part. Every named cell of a unit split into parts must
# lie in a listed part and every listed part must have a register, so the
# table cannot fall behind the RTL.
set part_cells [dict create]
set part_scope [dict create]
foreach scope $scopes {
  set module [get_property $scope ref_name]
  if { $scope eq $top } {
    set module [get_name $top]
  }
  set pattern [part_pattern $module]
  if { $pattern eq {} } {
    continue
  }
  set found {}
  foreach cell [children $scope] {
    set name [get_name $cell]
    if { [regexp {^_[0-9]+_$} $name] } {
      continue
    }
    if { ![regexp $pattern $name -> prefix] } {
      error "[get_full_name $cell] of $module lies in no part"
    }
    set part "[scope_prefix $scope]$prefix"
    dict lappend part_cells $part $cell
    dict set part_scope $part $scope
    lappend found [regsub -all {\[[0-9]+\]} $prefix {[*]}]
  }
  regsub {_stage[0-9]+$} $module {} base
  foreach prefix [dict get $unit_parts $base] {
    if { $prefix ni $found } {
      error "no register of part $prefix in $module ([get_full_name $scope])"
    }
  }
}
puts "parts: [dict size $part_cells]"

# Part of a path pin: the part of a named cell, the unit of a gate, the top
# module for the glue, and port for a top port
proc pin_part { pin } {
  if { [$pin is_top_level_port] } {
    return port
  }
  set instance [$pin instance]
  set scope [$instance parent]
  if { $scope eq $::top && [llength $::units] > 0 } {
    return [get_name $::top]
  }
  set module [expr { $scope eq $::top ? [get_name $::top] : [get_property $scope ref_name] }]
  set pattern [part_pattern $module]
  if { $pattern ne {} && [regexp $pattern [get_name $instance] -> prefix] } {
    return "[scope_prefix $scope]$prefix"
  }
  return [expr { $scope eq $::top ? [get_name $::top] : [get_full_name $scope] }]
}

# Path classes
# A path crosses when its pins lie in more than one unit or the glue, when a
# wire joins two pins of one unit through the unit's ports, or when it starts
# and ends in different parts. Its boundaries are the wires that leave a unit
# or the glue, or return to the same unit, with a top port as a scope of its
# own.
proc pin_scope { pin } {
  return [expr { [$pin is_top_level_port] ? "port" : [[$pin instance] parent] }]
}

proc path_class { path } {
  set parts {}
  set scopes {}
  set boundaries 0
  set returns 0
  set previous {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set part [pin_part $pin]
    if { [lindex $parts end] ne $part } {
      lappend parts $part
    }
    set scope [pin_scope $pin]
    if { $scope ne "port" && $scope ni $scopes } {
      lappend scopes $scope
    }
    if { $previous ne {} && [$previous is_driver] && [$pin is_load] } {
      set previous_scope [pin_scope $previous]
      if { $previous_scope ne $scope } {
        incr boundaries
      } elseif { $scope ne "port" && $scope ne $::top && [$previous net] ne [$pin net] } {
        incr boundaries
        set returns 1
      }
    }
    set previous $pin
  }
  set first [pin_part [get_property [lindex [get_property $path points] 0] pin]]
  set last [pin_part [get_property [lindex [get_property $path points] end] pin]]
  set crosses [expr { [llength $scopes] > 1 || $returns
    || ([dict exists $::part_cells $first] && [dict exists $::part_cells $last] && $first ne $last) }]
  return [list $crosses $boundaries [join $parts { > }]]
}

proc path_line { path } {
  return "[format %.1f [get_property $path slack]] [get_full_name [get_property $path startpoint]] ->\
    [get_full_name [get_property $path endpoint]] parts [lindex [path_class $path] 2]"
}

# Searches
# The worst path of every search is printed and kept for its check as text,
# because a later search frees the paths of an earlier one. A crossing search
# must return a crossing path, and a worst path that crosses must be found by
# the crossing searches, so that a gap in the searches stops the run.
set scene_of [dict create max WC min BC]
set check_of [dict create max setup min hold]
set worst [dict create]
set worst_crosses [dict create]
set crossing_searches {}

proc search { delay kind label args } {
  set check [dict get $::check_of $delay]
  if { $kind eq "crossing" && $delay eq "max" } {
    lappend ::crossing_searches [list $label $args]
  }
  set path [lindex [find_timing_paths -path_delay $delay -scenes [dict get $::scene_of $delay] \
    -sort_by_slack {*}$args] 0]
  if { $path eq {} } {
    return
  }
  set slack [get_property $path slack]
  set crosses [lindex [path_class $path] 0]
  set line [path_line $path]
  if { $kind eq "crossing" } {
    puts "$check $label: $line"
    if { !$crosses } {
      error "$check $label found a path that crosses no boundary: $line"
    }
  } else {
    dict set ::worst_crosses $check $crosses
  }
  set key "$check $kind"
  if { ![dict exists $::worst $key] || $slack < [lindex [dict get $::worst $key] 0] } {
    dict set ::worst $key [list $slack $line $args]
  }
}

# Leaf pins on the inner side of the unit ports, the drivers of each output
# and the loads of each input. A wire from one unit to the next crosses two
# ports in one edge, and OpenSTA takes only one -through per edge, so the
# searches go through these pins rather than the ports.
proc unit_side_pins { units direction } {
  set found {}
  foreach unit $units {
    set iterator [$unit pin_iterator]
    while { [$iterator has_next] } {
      set pin [$iterator next]
      if { [$pin port_name] in {i_clk i_rst_n} || [get_property $pin direction] ne $direction } {
        continue
      }
      set net [[$pin term] net]
      if { $net eq "NULL" } {
        continue
      }
      set net_pins [$net pin_iterator]
      while { [$net_pins has_next] } {
        set inner [$net_pins next]
        if { [$inner is_leaf] && ($direction eq "output" ? [$inner is_driver] : [$inner is_load]) } {
          lappend found $inner
        }
      }
      $net_pins finish
    }
    $iterator finish
  }
  return [lsort -unique $found]
}

set unit_drivers [unit_side_pins $units output]
set unit_loads [unit_side_pins $units input]
set glue_outputs {}
foreach cell $glue_cells {
  lappend glue_outputs {*}[get_pins -of_objects $cell -filter "direction == output"]
}

foreach delay {max min} {
  set check [dict get $check_of $delay]
  search $delay all {}

  # Out of a unit and into a unit, the same or another, and between the
  # units and the glue
  if { [llength $units] > 0 } {
    search $delay crossing "units" -through $unit_drivers -through $unit_loads
    if { [llength $glue_cells] > 0 } {
      search $delay crossing "units to glue" -through $unit_drivers -to $glue_cells
      search $delay crossing "glue to units" -from $glue_cells -through $unit_loads
      search $delay crossing "units through glue" -through $unit_drivers -through $glue_outputs
      search $delay crossing "glue through units" -through $glue_outputs -through $unit_loads
    }
  }

  # From the registers of each part to those of the other parts of its unit
  dict for {part cells} $part_cells {
    set others {}
    dict for {other other_cells} $part_cells {
      if { $other ne $part && [dict get $part_scope $other] eq [dict get $part_scope $part] } {
        lappend others {*}$other_cells
      }
    }
    search $delay crossing "from $part" -from $cells -to $others
  }

  if { [dict get $worst_crosses $check] } {
    set all_slack [lindex [dict get $worst "$check all"] 0]
    if { ![dict exists $worst "$check crossing"]
         || [lindex [dict get $worst "$check crossing"] 0] > $all_slack + 0.05 } {
      error "the worst $check path crosses a boundary but no crossing search found it:\
        [lindex [dict get $worst "$check all"] 1]"
    }
  }
}

# Further crossings
# Entering a unit or the glue is a load on a net from outside it: a load of
# a unit input, a glue cell fed from a unit or a top port, or a top output.
# Search m finds the worst path that enters m + 1 times, so it passes at
# least m units or glue stretches, and its slack is charged m further
# crossings. A path that passes more is charged in full by a later search.
# OpenSTA lets one edge meet two -through lists in a row, so a driver of a
# unit output or a glue cell must come between two entries.
set entries $unit_loads
set exits [concat $unit_drivers $glue_outputs]
foreach cell $glue_cells {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    set net [$pin net]
    if { $net eq "NULL" } {
      continue
    }
    set from_glue 0
    set net_pins [$net pin_iterator]
    while { [$net_pins has_next] } {
      set other [$net_pins next]
      if { [$other is_leaf] && [$other is_driver] } {
        set from_glue 1
      }
    }
    $net_pins finish
    if { !$from_glue } {
      lappend entries $pin
    }
  }
}
lappend entries {*}[all_outputs]

# Gates of a unit split into parts carry no part name, so a path can pass a
# part unseen, as every path through jmd_sqrd_wb or jmd_sqrd_operand does,
# since they have no register. A path that leaves a part through another
# part's gates and returns is not even seen to cross. So every path of a
# netlist with such units is charged one further crossing. That no path
# passes two parts unseen is assumed, not checked.
set unseen_crossings [expr { [dict size $part_cells] > 0 ? 1 : 0 }]
puts "unseen crossings: $unseen_crossings"

set charged {}
foreach kind {all crossing} {
  if { [dict exists $worst "setup $kind"] } {
    lassign [dict get $worst "setup $kind"] slack line
    set slack [expr { $slack - $unseen_crossings * $further_crossing }]
    lappend charged [list $slack "setup $kind charged: [format %.1f $slack] from $line"]
  }
}
set passes 1
while { [llength $units] > 0 } {
  set through [list -through $entries]
  for { set entry 0 } { $entry < $passes } { incr entry } {
    lappend through -through $exits -through $entries
  }
  set path [lindex [find_timing_paths -path_delay max -scenes WC -sort_by_slack {*}$through] 0]
  if { $path eq {} } {
    break
  }
  set line [path_line $path]
  if { [lindex [path_class $path] 1] < $passes + 1 } {
    error "setup through $passes found a path with fewer boundaries: $line"
  }
  set slack [expr { [get_property $path slack] - ($passes + $unseen_crossings) * $further_crossing }]
  lappend charged [list $slack "setup through $passes charged: [format %.1f $slack] from $line"]
  incr passes
}
puts "feedthrough depth: [expr { $passes - 1 }]"

# Hold of crossing paths
# Every crossing path that fails hold is held against the hold budget by its
# launch arrival: the clock to output of the launching flip-flop or macro, or
# the input delay of a top port, which is the first point of the path. Up
# to hold_paths failing paths are read per endpoint and search, and an
# endpoint with more stops the run.
set hold_paths 20
set hold_ends [dict create]
set hold_count 0
set earliest {}
foreach search $crossing_searches {
  lassign $search label through
  set ends [dict create]
  foreach path [find_timing_paths -path_delay min -scenes BC -sort_by_slack -slack_max 0 \
                  -group_path_count 1000000 -endpoint_path_count $hold_paths {*}$through] {
    if { [get_property $path slack] >= 0 } {
      continue
    }
    set end [get_full_name [get_property $path endpoint]]
    dict incr ends $end
    if { [dict get $ends $end] >= $hold_paths } {
      error "hold $label: $end has $hold_paths or more failing paths"
    }
    if { ![lindex [path_class $path] 0] } {
      error "hold $label found a path that crosses no boundary: [path_line $path]"
    }
    set launch_point [lindex [get_property $path points] 0]
    set launch_pin [get_property $launch_point pin]
    if { !([$launch_pin is_top_level_port] || [$launch_pin is_driver]) } {
      error "hold $label: the path starts at [get_full_name $launch_pin], not at a launch output"
    }
    set launch [get_property $launch_point arrival]
    dict set hold_ends $end 1
    incr hold_count
    if { $earliest eq {} || $launch < [lindex $earliest 0] } {
      set earliest [list $launch "[get_full_name $launch_pin] -> $end"]
    }
  }
}

# Hold failures that cross no boundary, inside one part or from a top port,
# are left to the layouts
set inside_ends [dict create]
foreach path [find_timing_paths -path_delay min -scenes BC -sort_by_slack -slack_max 0 \
                -group_path_count 1000000 -endpoint_path_count 1] {
  set end [get_full_name [get_property $path endpoint]]
  if { [get_property $path slack] < 0 && ![dict exists $hold_ends $end] } {
    dict set inside_ends $end 1
  }
}

# Results
foreach check {setup hold} {
  foreach kind {all crossing} {
    if { [dict exists $worst "$check $kind"] } {
      puts "$check $kind: [lindex [dict get $worst "$check $kind"] 1]"
    } else {
      puts "$check $kind: none"
    }
  }
}
foreach entry $charged {
  puts [lindex $entry 1]
}
puts "hold crossing failures: [dict size $hold_ends] endpoints, $hold_count paths"
if { $earliest ne {} } {
  puts "hold earliest launch: [format %.1f [lindex $earliest 0]] [lindex $earliest 1]"
}
puts "hold failures left to the layouts: [dict size $inside_ends] endpoints"

# Verdict
# The run passes when every setup slack, with its wire charge, is zero or
# more, and every crossing path that fails hold launches no earlier than the
# hold budget. Other hold failures are left to the layouts, which insert
# their own hold buffers.
set failures {}
foreach entry $charged {
  if { [lindex $entry 0] < 0 } {
    lappend failures [lindex [split [lindex $entry 1] :] 0]
  }
}
if { $earliest ne {} && [lindex $earliest 0] < $hold_budget } {
  lappend failures "hold launch under the budget"
}
puts "result: [expr { [llength $failures] == 0 ? "pass" : "fail ([join $failures {, }])" }]"

foreach delay {max min} {
  set check [dict get $check_of $delay]
  foreach kind {all crossing} {
    if { [dict exists $worst "$check $kind"] } {
      puts "\n$check $kind, [dict get $scene_of $delay]"
      set path [lindex [find_timing_paths -path_delay $delay -scenes [dict get $scene_of $delay] \
        -sort_by_slack {*}[lindex [dict get $worst "$check $kind"] 2]] 0]
      sta::report_path_end $path
    }
  }
}

puts "run time: [expr { [clock seconds] - $started }] s"
puts "memory: [expr { [sta::memory_usage] / 1000000 }] MB"
