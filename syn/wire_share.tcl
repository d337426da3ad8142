# Wire delay on the worst port paths of a routed layout at the slow corner,
# with and without its parasitics, run through the flow's `run` target like
# layout_check.tcl

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics go to the WC scene alone. A third scene, bare, has the WC
# libraries and keeps the default parasitics, which stay empty, so it times
# the same netlist with pin loads only, as sta-reduced times its netlist.
# define_scene only warns (STA-1555) of a library it cannot find, so
# syn/flow.sh fails the run on that warning.
read_spef -corner WC $::env(RESULTS_DIR)/6_final.spef
define_scene bare -liberty $::env(WC_LIB_FILES)
set_propagated_clock [all_clocks]

set scene WC
puts "design: [[ord::get_db_block] getName]"

# Ports and sequential pins
# The reset input is left out because sta-reduced sets a false path from
# it. Its paths end at the reset pins through the buffer tree that the layout
# builds, so their wire delay says nothing about the data paths.
set inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_name $port] ne "i_rst_n" } {
    lappend inputs $port
  }
}
set outputs [all_outputs]

# all_registers and the endpoints take in the RAM macros, whose read clock
# launches and whose timing checks capture like a flip-flop.
set register_ends {}
foreach pin [sta::endpoints] {
  if { ![$pin is_top_level_port] } {
    lappend register_ends $pin
  }
}
set register_starts [all_registers -clock_pins]

# Net wire of a path
# A step from a driver (a cell output or an input port) to a load (a cell
# input or an output port) crosses a net, so its arrival increment is wire.
# Every other step is a cell arc. The points begin at the input port or at
# the register output, so the clock tree is not counted.
proc wire_delay { path } {
  set wire 0.0
  set previous {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if { $previous ne {} && [$previous is_driver] && [$pin is_load] } {
      set wire [expr { $wire + $arrival - $previous_arrival }]
    }
    set previous $pin
    set previous_arrival $arrival
  }
  return $wire
}

# Arrival of the launching clock edge at the clock pins of a register or
# macro in a scene. The tag of a path names, among other fields, its scene
# (second) and its clock edge (fifth), and a clock path is marked (clock.
proc clock_arrival { instance scene edge } {
  set arrival {}
  foreach pin [get_pins -of_objects $instance -filter "direction == input"] {
    foreach vertex [$pin vertices] {
      foreach transition {rise fall} {
        set iterator [$vertex path_iterator $transition max]
        while { [$iterator has_next] } {
          set path [$iterator next]
          set tag [split [$path tag] " "]
          if { [lindex $tag 1] eq $scene && [lindex $tag 4] eq $edge
               && [string match "(clock*" [lindex $tag 5]] } {
            set time [get_property $path arrival]
            if { $arrival eq {} || $time > $arrival } {
              set arrival $time
            }
          }
        }
        $iterator finish
      }
    }
  }
  if { $arrival eq {} } {
    error "no $scene clock arrival at [get_full_name $instance]"
  }
  return $arrival
}

# Delay of a path from its launch: from the input port, or from the clock
# pin of the register, so that the clock-to-output arc, which the wire load
# slows as well, is counted. The clock network delay is left out.
proc path_delay { path scene } {
  set points [get_property $path points]
  set end [get_property [lindex $points end] arrival]
  if { [starts_at_port $path] } {
    return [expr { $end - [get_property [lindex $points 0] arrival] }]
  }
  set edge [lindex [split [[$path path] tag] " "] 4]
  set instance [[get_property $path startpoint] instance]
  return [expr { $end - [clock_arrival $instance $scene $edge] }]
}

proc worst_path { args } {
  return [lindex [find_timing_paths -path_delay max -scenes $::scene -sort_by_slack {*}$args] 0]
}

proc starts_at_port { path } {
  return [[get_property $path startpoint] is_top_level_port]
}

proc ends_at_port { path } {
  return [[get_property $path endpoint] is_top_level_port]
}

# A later search frees the paths of an earlier one, so each path is kept as
# its figures and its ends: slack, net wire, delay, start and end. A
# register start is kept as its instance, which report_checks -from takes.
set found [dict create input {} output {} through {}]

proc keep { kind path } {
  if { $path eq {} } {
    return
  }
  set start [get_property $path startpoint]
  if { ![$start is_top_level_port] } {
    set start [$start instance]
  }
  dict lappend ::found $kind [list [get_property $path slack] [wire_delay $path] \
    [path_delay $path $::scene] $start [get_property $path endpoint]]
}

# Worst setup path of each port
# The ten worst paths of a port, each to or from a different pin, hold the
# worst of each kind as a rule. Only when they do not is the search run again
# with the sequential pins named, which is much slower because the arrivals
# are found afresh from the named pins. Both kinds are taken from the ten
# before either search, which frees them.
proc first_path { paths test } {
  foreach path $paths {
    if { [{*}$test $path] } {
      return $path
    }
  }
  return {}
}

proc to_register { path } {
  return [expr { ![ends_at_port $path] }]
}

proc from_register { path } {
  return [expr { ![starts_at_port $path] }]
}

foreach port $inputs {
  set paths [find_timing_paths -path_delay max -scenes $scene -sort_by_slack -from $port \
    -group_path_count 10 -endpoint_path_count 1]
  set register_path [first_path $paths to_register]
  set port_path [first_path $paths ends_at_port]
  set searched_all [expr { [llength $paths] < 10 }]
  keep input $register_path
  keep through $port_path
  if { $register_path eq {} && !$searched_all && [llength $register_ends] > 0 } {
    keep input [worst_path -from $port -to $register_ends]
  }
  if { $port_path eq {} && !$searched_all } {
    keep through [worst_path -from $port -to $outputs]
  }
}

foreach port $outputs {
  set paths [find_timing_paths -path_delay max -scenes $scene -sort_by_slack -to $port \
    -group_path_count 10 -endpoint_path_count 10]
  set path [first_path $paths from_register]
  if { $path eq {} && [llength $paths] >= 10 && [llength $register_starts] > 0 } {
    set path [worst_path -from $register_starts -to $port]
  }
  keep output $path
}

# Same ends without parasitics
# The bare path is the worst one between the ends of the kept path, as
# sta-reduced would time it, so it need not pass the same pins. Each entry
# gains its full wire and bare delay: slack, net, full, delay, bare, start
# and end.
foreach kind [dict keys $found] {
  set entries {}
  foreach entry [dict get $found $kind] {
    lassign $entry slack net delay start end
    set path [lindex [find_timing_paths -path_delay max -scenes bare -from $start -to $end] 0]
    if { $path eq {} } {
      error "no bare path from [get_full_name $start] to [get_full_name $end]"
    }
    set bare [path_delay $path bare]
    lappend entries [list $slack $net [expr { $delay - $bare }] $delay $bare $start $end]
  }
  dict set found $kind $entries
}

# Results
# Each kind gives its worst path, the path with the most net wire and the
# path with the most full wire among the worst paths of its ports, each as
# net wire, full wire, slack, start and end. Every figure is in ps. The full
# wire of a path is its delay less its bare delay, and a negative one is
# listed, because wires should only slow a path.
puts "input ports: [llength $inputs]"
puts "output ports: [llength $outputs]"
set reported {}
foreach kind {input output through} {
  set paths [dict get $found $kind]
  puts "$kind paths: [llength $paths]"
  if { [llength $paths] == 0 } {
    continue
  }
  set worst {}
  set most_net {}
  set most_full {}
  set negative 0
  foreach entry $paths {
    lassign $entry slack net full delay bare start end
    puts [format "%s path: %.1f slack %.1f net %.1f full %.1f delay %.1f bare %s -> %s" $kind \
      $slack $net $full $delay $bare [get_full_name $start] [get_full_name $end]]
    if { $full < 0 } {
      puts [format "%s negative full wire: %.1f %s -> %s" $kind $full [get_full_name $start] \
        [get_full_name $end]]
      incr negative
    }
    if { $worst eq {} || $slack < [lindex $worst 0] } {
      set worst $entry
    }
    if { $most_net eq {} || $net > [lindex $most_net 1] } {
      set most_net $entry
    }
    if { $most_full eq {} || $full > [lindex $most_full 2] } {
      set most_full $entry
    }
  }
  puts "$kind negative: $negative"
  foreach {label entry} [list worst $worst "most net" $most_net "most full" $most_full] {
    lassign $entry slack net full delay bare start end
    puts [format "%s %s: %.1f net %.1f full %.1f slack %s -> %s" $kind $label $net $full $slack \
      [get_full_name $start] [get_full_name $end]]
    lappend reported "$kind $label" $start $end
  }
}

# Full reports of the paths above, to check the figures by hand. The net
# wire is the sum of the increments at the loads that follow a driver, and
# the full wire is the arrival at the end less the arrival at the input port
# or register clock pin, in WC less the same in bare.
foreach {label start end} $reported {
  foreach report_scene [list $scene bare] {
    puts "\n$label, $report_scene"
    report_checks -path_delay max -scenes $report_scene -from $start -to $end \
      -fields {input_pin slew cap} -format full -digits 1
  }
}

# Annotation of the parasitics of each scene. Those of bare are the
# default set, in which every driver is unannotated.
foreach {report_scene parasitics} [list $scene $scene bare default] {
  puts "\nparasitics, $report_scene"
  report_parasitic_annotation -name $parasitics
}

puts "memory: [expr { [sta::memory_usage] / 1000000 }] MB"
