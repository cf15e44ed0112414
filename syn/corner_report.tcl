# figures of the finished layout at both corners, run after the flow's final report
# (parasitics from extraction, propagated clock)
set report [open $::env(REPORTS_DIR)/btm_corners.rpt w]

# A path list is freed by the next search, so each slack is read at once. Slacks keep three decimals,
# so the check never passes a slack that only rounds to zero.
proc worst_slack_of {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } { return none }
  return [format %.3f [get_property [lindex $paths 0] slack]]
}

# endpoints with negative slack, zero slack being met
proc failing_endpoints {args} {
  set failing 0
  foreach path [find_timing_paths {*}$args -slack_max 0 -group_path_count 1000000 \
                  -endpoint_path_count 1] {
    if { [get_property $path slack] < 0 } { incr failing }
  }
  return $failing
}

foreach scene {WC BC} {
  puts $report "setup_slack_$scene [worst_slack_of -path_delay max -scenes $scene]"
  puts $report "hold_slack_$scene [worst_slack_of -path_delay min -scenes $scene]"
  puts $report "setup_failing_endpoints_$scene [failing_endpoints -path_delay max -scenes $scene]"
  puts $report "hold_failing_endpoints_$scene [failing_endpoints -path_delay min -scenes $scene]"
}

# cell count
set macros 0
set physical 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isFiller] || [string match ENDCAP* [$master getType]] ||
             [$master getType] eq "CORE_WELLTAP" } {
    incr physical
  } else {
    incr cells
  }
}
puts $report "standard_cells $cells"
puts $report "macros $macros"
puts $report "physical_cells $physical"

# a signal net with two or more pins needs a routed wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  incr signal_nets
  set wire [$net getWire]
  if { $wire eq "" || $wire eq "NULL" } { incr unrouted }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# hold buffers of the repair (named hold*): all of them, those in the fan-out of the inputs up to the
# first register or macro, and the most on one hold path from an input (the worst at BC into each
# endpoint)
set hold_total 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match hold* [$inst getName]] } { incr hold_total }
}
set register_masters [dict create]
foreach cell [all_registers -cells] {
  dict set register_masters [get_property $cell ref_name] 1
}

set nets {}
set visited [dict create]
set cone_holds 0
foreach bterm [[ord::get_db_block] getBTerms] {
  if { [$bterm getIoType] eq "INPUT" && [$bterm getName] ne "clk" && [$bterm getNet] ne "NULL" } {
    lappend nets [$bterm getNet]
  }
}
for { set index 0 } { $index < [llength $nets] } { incr index } {
  foreach iterm [[lindex $nets $index] getITerms] {
    if { ![$iterm isInputSignal] } { continue }
    set inst [$iterm getInst]
    set name [$inst getName]
    set master [$inst getMaster]
    if { [dict exists $visited $name] || [dict exists $register_masters [$master getName]] ||
         [$master isBlock] } {
      continue
    }
    dict set visited $name 1
    if { [string match hold* $name] } { incr cone_holds }
    foreach output [$inst getITerms] {
      if { [$output isOutputSignal] && [$output getNet] ne "NULL" } { lappend nets [$output getNet] }
    }
  }
}

set inputs {}
foreach port [all_inputs] {
  if { [get_full_name $port] ne "clk" } { lappend inputs $port }
}
set path_holds_max 0
set path_holds_port none
foreach path_end [find_timing_paths -path_delay min -scenes BC -from $inputs -group_path_count 1000000 \
                    -endpoint_path_count 1] {
  # a path lists both pins of every cell, so buffers are counted by instance
  set hold_insts [dict create]
  foreach pin [[$path_end path] pins] {
    set inst [$pin instance]
    if { $inst ne "NULL" && [string match hold* [get_full_name $inst]] } {
      dict set hold_insts [get_full_name $inst] 1
    }
  }
  set holds [dict size $hold_insts]
  if { $holds > $path_holds_max } {
    set path_holds_max $holds
    set path_holds_port [get_full_name [get_property $path_end startpoint]]
  }
}
puts $report "hold_buffers $hold_total"
puts $report "hold_buffers_input_fanout $cone_holds"
puts $report "hold_buffers_input_path_max $path_holds_max"
puts $report "hold_buffers_input_path_max_port [string map {" " _} $path_holds_port]"
close $report

report_checks -path_delay max -scenes WC -group_path_count 5 -digits 0 \
  > $::env(REPORTS_DIR)/btm_setup_WC.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -digits 0 \
  > $::env(REPORTS_DIR)/btm_hold_BC.rpt
