# One level stage at 400 MHz (ASAP7 units are picoseconds). Inputs come from
# the previous stage's registers and the row store, outputs go to registers.
current_design jmd_level

set clk_period 2500
set io_delay [expr {$clk_period * 0.2}]

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_input_delay $io_delay -clock core_clock [delete_from_list [all_inputs] [get_ports i_clk]]
set_output_delay $io_delay -clock core_clock [all_outputs]
