# timing of one flow stage at both corners, run by the flow's "run" target
# (BTM_STAGE names the stage, 2_floorplan by default)
source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[info exists ::env(BTM_STAGE)] ? $::env(BTM_STAGE) : "2_floorplan"}]
load_design $stage.odb $stage.sdc
set out $::env(REPORTS_DIR)/btm_${stage}

# the reset net is one unbuffered tree before placement, so recovery and removal are checked from
# placement on, and only data pins are timed here
set ::sta_recovery_removal_checks_enabled 0

# a path list is freed by the next search, so each slack is read at once
proc worst_slack_of {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } { return none }
  return [format %.0f [get_property [lindex $paths 0] slack]]
}

report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 0 > ${out}_setup_WC.txt
report_checks -path_delay min -scenes BC -group_path_count 5 -digits 0 > ${out}_hold_BC.txt

set summary [open ${out}_summary.txt w]
puts $summary "setup_slack_WC [worst_slack_of -path_delay max -scenes WC]"
puts $summary "hold_slack_BC [worst_slack_of -path_delay min -scenes BC]"
puts $summary "hold_slack_BC_to_registers [worst_slack_of -path_delay min -scenes BC \
  -to [all_registers -data_pins]]"
puts $summary "setup_failing_endpoints_WC [llength [find_timing_paths -path_delay max -scenes WC \
  -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]]"
set hold_ports 0
set hold_paths [find_timing_paths -path_delay min -scenes BC -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1]
foreach path $hold_paths {
  if { [string first / [get_full_name [get_property $path endpoint]]] < 0 } { incr hold_ports }
}
puts $summary "hold_failing_endpoints_BC [llength $hold_paths] (output ports: $hold_ports)"
close $summary
report_tns -max -digits 0 >> ${out}_summary.txt
report_tns -min -digits 0 >> ${out}_summary.txt
