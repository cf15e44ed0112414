# 409.6 MHz, units are picoseconds
set clk_period 2441
create_clock -name clk -period $clk_period [get_ports clk]

# asynchronous inputs each enter through a two-flop synchronizer, so no path from them is timed;
# every other input but the clock is synchronous to clk, which lets a unit use this file as its top
set async_patterns [list rst_n timepulse_i mod_data_a_i* mod_data_b_i*]
set async_inputs {}
set sync_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if { $name eq "clk" } {
    continue
  }
  set is_async 0
  foreach pattern $async_patterns {
    if { [string match $pattern $name] } {
      set is_async 1
    }
  }
  if { $is_async } {
    lappend async_inputs $port
  } else {
    lappend sync_inputs $port
  }
}

set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $sync_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $sync_inputs

set all_out [all_outputs]
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk $all_out
set_output_delay -min [expr {-$clk_period * 0.05}] -clock clk $all_out

if { [llength $async_inputs] > 0 } {
  set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $async_inputs
  set_input_delay -min [expr {$clk_period * 0.05}] -clock clk $async_inputs
  set_false_path -from $async_inputs
}
