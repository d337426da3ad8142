# 400 MHz core clock, ASAP7 units (ps)

set clk_period 2500
set clock_port [get_ports -quiet i_clk]

# A part without a clock port (jmd_sqrd_wb, jmd_sqrd_operand) is timed
# against a virtual clock, as if the flip-flops of its parent stood at its
# ports.
if { [llength $clock_port] > 0 } {
  create_clock -name core_clock -period $clk_period $clock_port
} else {
  create_clock -name core_clock -period $clk_period
}

# Port budgets
# A unit port faces a flip-flop in the neighbouring unit, or a RAM macro for
# the channel-state read ports listed below. The slow clock to output of
# 101 ps is what synthesis gives its flip-flops: DFFHQx4 with a fanout of
# one shows 100.8 ps at the slow corner in the path reports of
# synth-reduced-jmd_ctx. The liberty value of DFFHQNx1 (65 ps) is lower,
# but synthesis does not pick that cell. The other figures are liberty
# values of DFFHQNx1 (clock to output 30 ps fast, setup 28 ps, hold 14 ps)
# and of the fakeram7 macros (clock to output 218 ps, setup and hold 50 ps at
# every corner). Max delays add 100 ps for the wire between units. Min input
# delays use the flip-flop figure even for a macro, because the small stores
# in jmd_chst are flops.
set wire_delay 100
set flop_input [dict create max [expr {101 + $wire_delay}] min 30]
set flop_output [dict create max [expr {28 + $wire_delay}] min -14]
set macro_input [dict create max [expr {218 + $wire_delay}] min 30]
set macro_output [dict create max [expr {50 + $wire_delay}] min -50]

set macro_inputs {i_qh_rd_data* i_row_rd_data* i_soft_rd_data*}
set macro_outputs {}
foreach store {qh row soft} {
  foreach field {{} _ctx* _bank* _half* _last*} {
    lappend macro_outputs o_${store}_rd$field
  }
}

set data_inputs [delete_from_list [all_inputs] $clock_port]
set macro_input_ports [get_ports -quiet $macro_inputs]
set macro_output_ports [get_ports -quiet $macro_outputs]
set flop_input_ports [delete_from_list $data_inputs $macro_input_ports]
set flop_output_ports [delete_from_list [all_outputs] $macro_output_ports]

# Port delays are taken from the clock at one of our own flip-flops, not from
# the ideal clock. The neighbour hangs off the same balanced tree, and against
# the ideal clock every input would see the whole insertion delay (about
# 250 ps) as a hold violation and fill the block with hold buffers. Before the
# clock tree is built this is the ideal clock.
set reference {}
foreach pin [all_registers -clock_pins] {
  if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference [list -reference_pin $pin]
    break
  }
}
if { $reference eq {} && [llength $clock_port] > 0 } {
  error "no flip-flop to reference the port delays to"
}

proc port_delay { command budget ports } {
  if { [llength $ports] == 0 } {
    return
  }
  foreach bound {max min} {
    $command -$bound [dict get $budget $bound] -clock core_clock {*}$::reference $ports
  }
}

port_delay set_input_delay $flop_input $flop_input_ports
port_delay set_input_delay $macro_input $macro_input_ports
port_delay set_output_delay $flop_output $flop_output_ports
port_delay set_output_delay $macro_output $macro_output_ports
