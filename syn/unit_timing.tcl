# register-to-register timing of one unit, run by syn/unit_run.sh
# (BTM_NETLIST may name another netlist, such as the flow's 1_2_yosys.v)
set top $::env(BTM_TOP)
set out $::env(BTM_OUT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros [list fakeram7_64x256 fakeram7_128x64 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39]

define_corners slow fast
foreach {corner tag} {slow SS fast FF} {
  foreach lib [list AO_RVT_${tag}_nldm_211120.lib.gz INVBUF_RVT_${tag}_nldm_220122.lib.gz \
                 OA_RVT_${tag}_nldm_211120.lib.gz SEQ_RVT_${tag}_nldm_220123.lib \
                 SIMPLE_RVT_${tag}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$lib
  }
}

# the macro models have one corner only
foreach corner {slow fast} {
  foreach m $macros { read_liberty -corner $corner $lib_dir/$m.lib }
}
set netlist [expr {[info exists ::env(BTM_NETLIST)] ? $::env(BTM_NETLIST) : "$out/$top.v"}]
read_verilog $netlist
link_design $top

# inputs and outputs carry no delay here, so only paths between registers and macros are timed
create_clock -name clk -period 2441 [get_ports clk]

# the reset net is one unbuffered tree before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -scenes slow -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 0 > $out/setup_paths.txt
report_checks -path_delay min -scenes fast -group_path_count 3 -digits 0 > $out/hold_paths.txt

# a path list is freed by the next search, so each slack is read at once
proc worst_slack_of {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } { return none }
  return [format %.0f [get_property [lindex $paths 0] slack]]
}

set report [open $out/timing.txt w]
set setup_slack [worst_slack_of -path_delay max -scenes slow]
set hold_slack [worst_slack_of -path_delay min -scenes fast]
set failing [llength [find_timing_paths -path_delay max -scenes slow -slack_max 0 \
                        -group_path_count 100000 -endpoint_path_count 1]]
puts $report "setup_slack_slow $setup_slack"
puts $report "hold_slack_fast $hold_slack"
puts $report "setup_failing_endpoints $failing"
close $report
report_tns -max -digits 0 >> $out/timing.txt
