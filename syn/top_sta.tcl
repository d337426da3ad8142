# Timing of the stitched reduced netlist, setup at WC and hold at BC

# Wire margin
# The netlist has no wires, so every setup check carries one margin for
# them as clock uncertainty. It is the largest drop from a part's
# synthesized worst setup slack (synth-reduced-<part>) to its routed WC
# setup slack (pnr-<part>) among the 14 parts laid out:
# jmd_chst_row_lower, +1958.2 ps after synthesis and +1289.6 ps routed.
set wire_margin 668.6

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

set_clock_uncertainty -setup $wire_margin [all_clocks]
puts "wire margin: $wire_margin"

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

# Searches
# The worst path of every search is printed and kept for its check as text,
# because a later search frees the paths of an earlier one. Each path is also
# classed by its own pins: it crosses when they lie in more than one unit or
# the glue, when a wire joins two pins of one unit through the unit's ports,
# or when it starts and ends in different parts. A crossing search must
# return a crossing path, and a worst path that crosses must be found by the
# crossing searches, so that a gap in the searches stops the run.
set scene_of [dict create max WC min BC]
set check_of [dict create max setup min hold]
set worst [dict create]
set worst_crosses [dict create]

proc search { delay kind label args } {
  set path [lindex [find_timing_paths -path_delay $delay -scenes [dict get $::scene_of $delay] \
    -sort_by_slack {*}$args] 0]
  if { $path eq {} } {
    return
  }
  set slack [get_property $path slack]
  set parts {}
  set scopes {}
  set returns 0
  set previous {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set part [pin_part $pin]
    if { [lindex $parts end] ne $part } {
      lappend parts $part
    }
    if { [$pin is_top_level_port] } {
      set previous {}
      continue
    }
    set scope [[$pin instance] parent]
    if { $scope ni $scopes } {
      lappend scopes $scope
    }
    if { $previous ne {} && [$previous is_driver] && [$pin is_load] && $scope ne $::top
         && [[$previous instance] parent] eq $scope && [$previous net] ne [$pin net] } {
      set returns 1
    }
    set previous $pin
  }
  set first [pin_part [get_property [lindex [get_property $path points] 0] pin]]
  set last [pin_part [get_property [lindex [get_property $path points] end] pin]]
  set crosses [expr { [llength $scopes] > 1 || $returns
    || ([dict exists $::part_cells $first] && [dict exists $::part_cells $last] && $first ne $last) }]

  set line "[format %.1f $slack] [get_full_name [get_property $path startpoint]] ->\
    [get_full_name [get_property $path endpoint]] parts [join $parts { > }]"
  set check [dict get $::check_of $delay]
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
