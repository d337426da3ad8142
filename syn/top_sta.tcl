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
# Each line of the table from syn/gate/stitch.py names a part, its instance
# count and the parasitics of its layout.
set layouts [dict create]
set table [open $::env(JMD_PARTS)]
foreach line [split [string trim [read $table]] "\n"] {
  dict set layouts [lindex $line 0] [lrange $line 1 2]
}
close $table

set top [sta::top_instance]
set part_of [dict create]
set outside {}
proc walk { instance } {
  set children [$instance child_iterator]
  while { [$children has_next] } {
    set child [$children next]
    if { [$child is_leaf] } {
      lappend ::outside $child
    } elseif { [dict exists $::layouts [get_property $child ref_name]] } {
      dict set ::part_of $child [get_property $child ref_name]
    } else {
      walk $child
    }
  }
  $children finish
}
walk $top

set counts [dict create]
dict for {instance part} $part_of {
  dict incr counts $part
  read_spef -path [get_full_name $instance] [lindex [dict get $layouts $part] 1]
}
if { [lsort -stride 2 [dict map {part entry} $layouts { lindex $entry 0 }]] ne [lsort -stride 2 $counts] } {
  error "the parts found differ from the table of syn/gate/stitch.py"
}
puts "parts: [dict size $layouts]"
puts "part instances: [dict size $part_of]"

# Cells outside parts
# Synthesis puts a buffer where a connecting unit drives two of its ports
# from one net. Such a buffer stands for wire, so only the net into it is
# charged. The cells of the top itself are its own logic.
set buffers [dict create]
foreach cell $outside {
  puts "outside parts: [get_full_name $cell] ([get_property $cell ref_name])"
  if { [$cell parent] ne $top } {
    if { ![[$cell liberty_cell] is_buffer] } {
      error "[get_full_name $cell] in a connecting unit is not a buffer"
    }
    dict set buffers $cell 1
  }
}

# Nets between parts
# OpenSTA gives a wire edge no delay when its load lies beyond the extracted
# network of its driver. This is so on every net between parts and at the
# ports of the top, whose port delays hold their wire, and it makes the
# clock ideal at the clock port of every part. An edge from a part or the
# glue of the top into another part, the glue or a buffer, or back into its
# own part through the part's ports, gets the SDC's wire budget at max and
# 0 at min, where the SDC has no wire.
proc block { pin } {
  set cell [$pin instance]
  if { [dict exists $::part_of [$cell parent]] } {
    return [$cell parent]
  }
  return [expr { [dict exists $::buffers $cell] ? $cell : $::top }]
}

set drivers {}
foreach instance [dict keys $part_of] {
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
  if { ![dict exists $buffers $cell] } {
    lappend drivers {*}[get_pins -of_objects $cell -filter "direction == output"]
  }
}

set crossing_loads {}
set crossing_drivers 0
foreach driver [lsort -unique $drivers] {
  set loads {}
  foreach vertex [$driver vertices] {
    set edges [$vertex out_edge_iterator]
    while { [$edges has_next] } {
      set load [[[$edges next] to] pin]
      if { ![$load is_top_level_port]
           && ([block $load] ne [block $driver] || [$load net] ne [$driver net]) } {
        lappend loads $load
      }
    }
    $edges finish
  }
  if { [llength $loads] > 0 } {
    foreach scene {WC BC} {
      set_assigned_delay -net -scene $scene -max -from $driver -to $loads $wire_delay
      set_assigned_delay -net -scene $scene -min -from $driver -to $loads 0
    }
    lappend crossing_loads {*}$loads
    incr crossing_drivers
  }
}
puts "wire between parts: [format %.1f $wire_delay] ps"
puts "boundary nets: $crossing_drivers drivers, [llength $crossing_loads] loads"

# Setup at WC and hold at BC, over all paths and over those that cross a
# part boundary, that is pass a charged load
sta::set_report_path_fields 1 1 0 1 1 0 0 0
set failures {}
set count_limit 100000
foreach {check delay scene} {setup max WC hold min BC} {
  foreach {kind through} [list all {} crossing [list -through $crossing_loads]] {
    set path {}
    if { $kind eq "all" || [llength $crossing_loads] > 0 } {
      set path [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack {*}$through] 0]
    }
    if { $path eq {} } {
      puts "$check $kind: none"
      continue
    }
    set slack [get_property $path slack]
    puts "$check $kind: [format %.1f $slack] [get_full_name [get_property $path startpoint]] ->\
      [get_full_name [get_property $path endpoint]]"
    puts "\n$check $kind, $scene"
    sta::report_path_end $path
    puts ""
    if { $slack < 0 } {
      lappend failures "$check $kind"
    }
  }

  set paths [find_timing_paths -path_delay $delay -scenes $scene -slack_max 0 \
    -group_path_count $count_limit -endpoint_path_count 1]
  set failing 0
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
