# 409.6 MHz, units are picoseconds
set clk_period 2441
# the clock tree hook sources this file again, with the clock already built and propagated
if { [llength [get_clocks -quiet clk]] == 0 } {
  create_clock -name clk -period $clk_period [get_ports clk]
}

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

# Port delays as fractions of the period, from the clock at the reference flop below: input max and
# min, output max and min. The maximum budgets leave 40 % (976 ps) to a path that crosses a unit.
#   input max 30 % (732 ps): the neighbour's flop, logic and wire before the port
#   input min 1 % (24 ps): the earliest change, which the neighbour's output minimum promises
#   output max 30 % (732 ps): the neighbour's logic and setup after the port
#   output min -1 % (hold of 24 ps at the receiver): a flop and a port buffer take about 70 ps at BC,
#     so with the repair margin of 25 ps neither side of a port needs a hold chain of its own
# The whole design keeps 5 % (122 ps) for its minimum budgets, because its ports are pins of the chip
# and their delays start from the clk pin.
set port_budget_of [dict create default {0.3 0.01 0.3 -0.01} btm_dfe {0.3 0.05 0.3 -0.05}]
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
set all_out [all_outputs]

# A unit's neighbours sit on the same clock tree in the whole design, so a unit's port delays start
# from the clock at one of its own flops (-reference_pin) and not at the clk port. The analysis takes
# that flop's clock arrival at each corner, none while the clock is ideal and the propagated one after
# the tree is built. Until then the first flop by name stands in, and syn/cts_pre.tcl moves the
# reference to the flop of median clock latency before the repair of clock tree synthesis.
# The whole design keeps its delays at the clk port, which is a pin of the chip.
set reference {}
if { $design ne "btm_dfe" } {
  if { [info exists ::btm_reference_pin] } {
    set reference [list -reference_pin $::btm_reference_pin]
  } else {
    set flop_clocks {}
    foreach pin [all_registers -edge_triggered -clock_pins] {
      if { ![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]] } {
        lappend flop_clocks [list [get_full_name $pin] $pin]
      }
    }
    if { [llength $flop_clocks] > 0 } {
      set reference [list -reference_pin [lindex [lsort -index 0 $flop_clocks] 0 1]]
    }
  }
}

# a reference that moves replaces the delays before it
if { [llength $sync_inputs] > 0 } {
  unset_input_delay $sync_inputs
}
unset_output_delay $all_out

set_input_delay -max [expr {$clk_period * $input_max}] -clock clk {*}$reference $sync_inputs
set_input_delay -min [expr {$clk_period * $input_min}] -clock clk {*}$reference $sync_inputs

set_output_delay -max [expr {$clk_period * $output_max}] -clock clk {*}$reference $all_out
set_output_delay -min [expr {$clk_period * $output_min}] -clock clk {*}$reference $all_out

# asynchronous inputs are delayed like the others but not timed, because only their synchronizer
# samples them
if { [llength $async_inputs] > 0 } {
  set_input_delay -max [expr {$clk_period * $input_max}] -clock clk $async_inputs
  set_input_delay -min [expr {$clk_period * $input_min}] -clock clk $async_inputs
  set_false_path -from $async_inputs
}
