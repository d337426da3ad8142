# Wire delay on the worst port paths of a routed layout at the slow corner,
# run through the flow's `run` target like layout_check.tcl

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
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

# Wire delay of a path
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

proc path_delay { path } {
  set points [get_property $path points]
  return [expr { [get_property [lindex $points end] arrival]
    - [get_property [lindex $points 0] arrival] }]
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
# its figures and its ends: slack, wire, delay, start and end. A register
# start is kept as its instance, which report_checks -from takes.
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
    [path_delay $path] $start [get_property $path endpoint]]
}

# Worst setup path of each port
# The ten worst paths of a port, each to or from a different pin, hold the
# worst of each kind as a rule. Only when they do not is the search run again
# with the sequential pins named, which is much slower because the arrivals
# are found afresh from the named pins.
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
  set path [first_path $paths to_register]
  if { $path eq {} && [llength $paths] >= 10 && [llength $register_ends] > 0 } {
    set path [worst_path -from $port -to $register_ends]
  }
  keep input $path
  set path [first_path $paths ends_at_port]
  if { $path eq {} && [llength $paths] >= 10 } {
    set path [worst_path -from $port -to $outputs]
  }
  keep through $path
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

# Results
# Each kind gives its worst path and the path with the most wire among the
# worst paths of its ports, each as wire, slack, start and end. Every figure
# is in ps. The delay of a path runs from the input port or the register
# output to the end, without the clock-to-output arc.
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
  set most {}
  foreach entry $paths {
    lassign $entry slack wire delay start end
    puts [format "%s path: %.1f slack %.1f wire %.1f delay %s -> %s" $kind $slack $wire $delay \
      [get_full_name $start] [get_full_name $end]]
    if { $worst eq {} || $slack < [lindex $worst 0] } {
      set worst $entry
    }
    if { $most eq {} || $wire > [lindex $most 1] } {
      set most $entry
    }
  }
  foreach {label entry} [list worst $worst "most wire" $most] {
    lassign $entry slack wire delay start end
    puts [format "%s %s: %.1f wire %.1f slack %s -> %s" $kind $label $wire $slack \
      [get_full_name $start] [get_full_name $end]]
    lappend reported "$kind $label" $start $end
  }
}

# Full reports of the paths above, to check the wire figures by hand: the
# wire is the sum of the increments at the loads that follow a driver
foreach {label start end} $reported {
  puts "\n$label, $scene"
  report_checks -path_delay max -scenes $scene -from $start -to $end \
    -fields {input_pin slew cap} -format full -digits 1
}

puts "memory: [expr { [sta::memory_usage] / 1000000 }] MB"
