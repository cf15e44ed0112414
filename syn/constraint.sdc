# 409.6 MHz, units are picoseconds
set clk_period 2441
create_clock -name clk -period $clk_period [get_ports clk]

# One file constrains the whole design and each unit laid out on its own (the flow's DESIGN_NAME).
# Inputs that enter through a two-flop synchronizer are asynchronous. Every other input but the clock
# is synchronous to clk, and at a unit's boundary so is rst_ni, which comes from the reset synchronizer
# of the top.
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "btm_dfe"}]
set async_patterns_of [dict create \
  btm_dfe {rst_n timepulse_i mod_data_a_i* mod_data_b_i*} \
  btm_timebase {timepulse_i} \
  btm_modif {mod_data_a_i* mod_data_b_i*}]
set async_patterns {}
if { [dict exists $async_patterns_of $design] } {
  set async_patterns [dict get $async_patterns_of $design]
}

# port delays as fractions of the period: input max and min, output max and min
# (a negative output minimum asks for that much hold at the receiver)
set port_budget_of [dict create default {0.3 0.05 0.3 -0.05}]
set port_budget [dict get $port_budget_of default]
if { [dict exists $port_budget_of $design] } {
  set port_budget [dict get $port_budget_of $design]
}
lassign $port_budget input_max input_min output_max output_min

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

set_input_delay -max [expr {$clk_period * $input_max}] -clock clk $sync_inputs
set_input_delay -min [expr {$clk_period * $input_min}] -clock clk $sync_inputs

set all_out [all_outputs]
set_output_delay -max [expr {$clk_period * $output_max}] -clock clk $all_out
set_output_delay -min [expr {$clk_period * $output_min}] -clock clk $all_out

# asynchronous inputs are delayed like the others but not timed, because only their synchronizer
# samples them
if { [llength $async_inputs] > 0 } {
  set_input_delay -max [expr {$clk_period * $input_max}] -clock clk $async_inputs
  set_input_delay -min [expr {$clk_period * $input_min}] -clock clk $async_inputs
  set_false_path -from $async_inputs
}
