# 409.6 MHz, units are picoseconds
set clk_period 2441
create_clock -name clk -period $clk_period [get_ports clk]

set sync_inputs [list psel penable pwrite tready]
foreach bus {paddr pwdata pstrb pprot} {
  lappend sync_inputs {*}[get_ports ${bus}*]
}
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk [get_ports $sync_inputs]
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk [get_ports $sync_inputs]

set all_out [all_outputs]
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk $all_out
set_output_delay -min [expr {-$clk_period * 0.05}] -clock clk $all_out

# asynchronous inputs each enter through a two-flop synchronizer, so no path from them is timed
set async_inputs [list rst_n timepulse_i {*}[get_ports mod_data_a_i*] {*}[get_ports mod_data_b_i*]]
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk [get_ports $async_inputs]
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk [get_ports $async_inputs]
set_false_path -from [get_ports $async_inputs]
