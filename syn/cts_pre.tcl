# The port delays of a unit start from the clock at one of its flops (constraint.sdc). Once the tree
# is built, and before the repair of clock tree synthesis, that reference moves to the flop of median
# clock latency at WC, so a flop at either end of the tree does not set the port timing.
set ::btm_constraint_file [file join [file dirname [file normalize [info script]]] constraint.sdc]
rename repair_timing_helper btm_repair_timing_helper

proc repair_timing_helper { args } {
  if { $::env(DESIGN_NAME) ne "btm_dfe" } {
    set latencies {}
    foreach pin [all_registers -edge_triggered -clock_pins] {
      if { ![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]] } {
        lappend latencies [list [get_property $pin arrival_max_rise] [get_full_name $pin] $pin]
      }
    }
    if { [llength $latencies] > 0 } {
      set latencies [lsort -real -index 0 [lsort -index 1 $latencies]]
      set median [lindex $latencies [expr {[llength $latencies] / 2}]]
      set ::btm_reference_pin [lindex $median 2]
      source $::btm_constraint_file
      puts [format "port delays refer to %s, clock latency %.0f ps at WC (flops %.0f to %.0f ps)" \
        [lindex $median 1] [lindex $median 0] [lindex $latencies 0 0] [lindex $latencies end 0]]
    }
  }
  # The platform marks every xp cell dont_use, the hold buffers HB1xp67 to HB4xp67 among them, so the
  # repair builds hold delay from BUFx2 at about 13 ps a stage (BC). The final filter's input write
  # register is clocked 185 ps (BC) after the reference flop and took 14 buffers on each bit. HB4xp67
  # gives about 37 ps at the area of 1.4 BUFx2, which leaves four.
  unset_dont_use [get_lib_cells */HB*xp67_ASAP7_75t_*]
  btm_repair_timing_helper {*}$args
}
