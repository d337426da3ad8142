# Timing of the reduced build from the routed netlists of its parts

set started [clock seconds]

# Libraries
# The macro libraries sit in both lists and are read for each corner.
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(JMD_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

read_verilog $::env(JMD_NETLIST)
link_design $::env(JMD_DESIGN)
read_sdc $::env(JMD_SDC)
set_propagated_clock [all_clocks]
puts "cells: [sta::network_leaf_instance_count]"

# Parts
# The table of syn/gate/stitch.py gives each part, its instance count and
# the parasitics of its layout.
set layouts [dict create]
set table [open $::env(JMD_PARTS)]
foreach line [split [string trim [read $table]] "\n"] {
  lassign $line part count spef
  dict set layouts $part [list $count $spef]
}
close $table

set top [sta::top_instance]
set part_instances [dict create]
set outside {}
proc walk { instance } {
  set children [$instance child_iterator]
  while { [$children has_next] } {
    set child [$children next]
    if { [$child is_leaf] } {
      lappend ::outside $child
    } elseif { [dict exists $::layouts [get_property $child ref_name]] } {
      dict set ::part_instances $child [get_property $child ref_name]
    } else {
      walk $child
    }
  }
  $children finish
}
walk $top

set found [dict create]
dict for {instance part} $part_instances {
  dict incr found $part
  read_spef -path [get_full_name $instance] [lindex [dict get $layouts $part] 1]
}
dict for {part entry} $layouts {
  set count [expr { [dict exists $found $part] ? [dict get $found $part] : 0 }]
  if { $count != [lindex $entry 0] } {
    error "$part: $count instances found, [lindex $entry 0] stitched"
  }
}
puts "parts: [dict size $layouts]"
puts "part instances: [dict size $part_instances]"

# Cells outside parts
# Synthesis puts a buffer where a connecting unit drives two of its ports
# from one net. Such a buffer stands for wire, so only the net into it is
# charged below. The cells of the top itself are its own logic.
set buffers [dict create]
foreach cell $outside {
  if { [$cell parent] ne $top } {
    if { ![[$cell liberty_cell] is_buffer] } {
      error "[get_full_name $cell] in a connecting unit is not a buffer"
    }
    dict set buffers $cell 1
  }
  puts "outside parts: [get_full_name $cell] ([get_property $cell ref_name])"
}

# Nets between parts
# OpenSTA gives a wire edge no delay when its load lies beyond the extracted
# network of its driver, as on every net between parts. Such an edge gets
# the SDC's wire budget at max and 0 at min, the SDC's min input delays
# having no wire. So do edges into the glue of the top or into a connecting
# unit buffer, and edges that leave a part and come back into it. Edges at a
# port of the top get 0, because the port delays hold their wire and the
# clock is ideal at the clock port of every part.
proc block { pin } {
  set cell [$pin instance]
  if { [dict exists $::part_instances [$cell parent]] } {
    return [$cell parent]
  }
  return [expr { [dict exists $::buffers $cell] ? $cell : $::top }]
}

proc assign_wire { driver loads max } {
  foreach scene {WC BC} {
    set_assigned_delay -net -scene $scene -max -from $driver -to $loads $max
    set_assigned_delay -net -scene $scene -min -from $driver -to $loads 0
  }
}

set drivers {}
foreach instance [dict keys $part_instances] {
  foreach pin [get_pins -of_objects $instance -filter "direction == output"] {
    set net_pins [$pin connected_pin_iterator]
    while { [$net_pins has_next] } {
      set driver [$net_pins next]
      if { [$driver is_leaf] && [$driver is_driver] && [[$driver instance] parent] eq $instance } {
        lappend drivers $driver
      }
    }
    $net_pins finish
  }
}
foreach cell $outside {
  lappend drivers {*}[get_pins -of_objects $cell -filter "direction == output"]
}
foreach port [all_inputs] {
  lappend drivers [$top find_pin [get_name $port]]
}

set boundary_loads {}
set boundary_drivers 0
foreach driver [lsort -unique $drivers] {
  set charged {}
  set free {}
  foreach vertex [$driver vertices] {
    set edges [$vertex out_edge_iterator]
    while { [$edges has_next] } {
      set load [[[$edges next] to] pin]
      if { [$driver is_top_level_port] || [$load is_top_level_port]
           || [dict exists $buffers [$driver instance]] } {
        lappend free $load
      } elseif { [block $load] ne [block $driver] || [$load net] ne [$driver net] } {
        lappend charged $load
      }
    }
    $edges finish
  }
  if { [llength $charged] > 0 } {
    assign_wire $driver $charged $wire_delay
    lappend boundary_loads {*}$charged
    incr boundary_drivers
  }
  if { [llength $free] > 0 } {
    assign_wire $driver $free 0
  }
}
puts "wire between parts: [format %.1f $wire_delay] ps"
puts "boundary nets: $boundary_drivers drivers, [llength $boundary_loads] loads"

# Setup at WC and hold at BC, over all paths and over those that cross a part
# boundary, that is pass a charged load
proc path_line { path } {
  return "[format %.1f [get_property $path slack]] [get_full_name [get_property $path startpoint]] ->\
    [get_full_name [get_property $path endpoint]]"
}

sta::set_report_path_fields 1 1 0 1 1 0 0 0
set failures {}
set count_limit 100000
foreach {check delay scene} {setup max WC hold min BC} {
  foreach {kind through} [list all {} crossing [list -through $boundary_loads]] {
    set path {}
    if { $kind eq "all" || [llength $boundary_loads] > 0 } {
      set path [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack {*}$through] 0]
    }
    if { $path eq {} } {
      puts "$check $kind: none"
      continue
    }
    puts "$check $kind: [path_line $path]"
    if { [get_property $path slack] < 0 } {
      lappend failures "$check $kind"
    }
    puts "\n$check $kind, $scene"
    sta::report_path_end $path
    puts ""
  }

  set failing 0
  set paths [find_timing_paths -path_delay $delay -scenes $scene -slack_max 0 \
    -group_path_count $count_limit -endpoint_path_count 1]
  foreach path $paths {
    if { [get_property $path slack] < 0 } {
      incr failing
    }
  }
  puts "$check failing endpoints: $failing[expr { [llength $paths] >= $count_limit ? " or more" : "" }]"
}

puts "result: [expr { [llength $failures] == 0 ? "pass" : "fail ([join $failures {, }])" }]"
puts "run time: [expr { [clock seconds] - $started }] s"
puts "memory: [expr { [sta::memory_usage] / 1000000 }] MB"
