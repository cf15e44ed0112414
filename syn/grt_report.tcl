# corner figures of a unit's global route, with a propagated clock and parasitics estimated from the
# global route, for units whose detailed routing does not finish on the build host
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -global_routing
source $::env(BTM_ROOT)/syn/corner_report.tcl
