# 409.6 MHz, units are picoseconds
set clk_period 2441
# the clock tree hook sources this file again, with the clock already built and propagated
if { [llength [get_clocks -quiet clk]] == 0 } {
  create_clock -name clk -period $clk_period [get_ports clk]
}

# One file constrains the whole design and each unit laid out on its own (the flow's DESIGN_NAME).
# Inputs that enter through a two-flop synchronizer are asynchronous. Every other input but the clock
# is synchronous to clk, and at a unit's boundary so is rst_ni, which comes from the reset synchronizer
# of the top. The timing inputs are asynchronous inputs whose instant enters a timestamp.
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "btm_dfe"}]
set async_patterns_of [dict create \
  btm_dfe {rst_n timepulse_i ptp_event_i* mod_data_a_i* mod_data_b_i*} \
  btm_timebase {timepulse_i} \
  btm_ptp {ptp_event_i*} \
  btm_modif {mod_data_a_i* mod_data_b_i*}]
set async_patterns {}
if { [dict exists $async_patterns_of $design] } {
  set async_patterns [dict get $async_patterns_of $design]
}

# Window of a timing input, in ps: the delay from the port to its synchronizer's first flop less that
# flop's clock arrival, measured from the clock at the reference below, setup and hold included. Every
# stamp moves by as much. The port buffer (25 ps) and the flop's setup time (34 ps) at WC already take
# more than the 29 ps that the capture bound leaves beyond half a cycle at +500 ppm, so the window
# is sized for what a layout holds, and the stamp bound carries it.
set timing_window_of [dict create timepulse_i {100 -50} ptp_event_i* {100 -50}]

# Window of the modulator clocks, in ps after the clock at the reference: both leave their flops
# through a port buffer, and every sample's instant moves with them.
set modulator_clock_window {0 150}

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
set timing_inputs {}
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
  set window {}
  dict for {pattern bounds} $timing_window_of {
    if { [string match $pattern $name] } {
      set window $bounds
    }
  }
  if { $is_async && [llength $window] } {
    lappend timing_inputs [list $port $window]
  } elseif { $is_async } {
    lappend async_inputs $port
  } else {
    lappend sync_inputs $port
  }
}
set all_out [all_outputs]
set modulator_clocks [get_ports -quiet {mod_clk_a_o mod_clk_b_o}]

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
foreach timing_input $timing_inputs {
  unset_input_delay [lindex $timing_input 0]
}
unset_output_delay $all_out

set_input_delay -max [expr {$clk_period * $input_max}] -clock clk {*}$reference $sync_inputs
set_input_delay -min [expr {$clk_period * $input_min}] -clock clk {*}$reference $sync_inputs

set_output_delay -max [expr {$clk_period * $output_max}] -clock clk {*}$reference $all_out
set_output_delay -min [expr {$clk_period * $output_min}] -clock clk {*}$reference $all_out

# the modulator clocks leave within their window: max delay is the period less the window's end
if { [llength $modulator_clocks] > 0 } {
  lassign $modulator_clock_window window_early window_late
  set_output_delay -max [expr {$clk_period - $window_late}] -clock clk {*}$reference $modulator_clocks
  set_output_delay -min [expr {-$window_early}] -clock clk {*}$reference $modulator_clocks
}

# Asynchronous inputs are delayed like the others but not timed, because only their synchronizer
# samples them. A timing input launches at the reference clock edge, and its path to the first flop
# is held inside its window by a maximum and a minimum delay, which replace the clock's check.
if { [llength $async_inputs] > 0 } {
  set_input_delay -max [expr {$clk_period * $input_max}] -clock clk $async_inputs
  set_input_delay -min [expr {$clk_period * $input_min}] -clock clk $async_inputs
  set_false_path -from $async_inputs
}
foreach timing_input $timing_inputs {
  lassign $timing_input port window
  lassign $window window_late window_early
  set_input_delay 0 -clock clk {*}$reference $port
  set_max_delay $window_late -from $port
  set_min_delay $window_early -from $port
}

# Every input is driven by a port buffer of the neighbour, and every output drives the inputs of a
# few cells and a short wire, the net load that the platform gives its mapping (3.898 fF). The whole
# design takes the same, because its ports meet the chip's own logic and pad drivers.
set driven_inputs {}
foreach port [all_inputs] {
  if { [get_full_name $port] ne "clk" } {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 3.898 $all_out
