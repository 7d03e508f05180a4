# ============================================================================
# retime.tcl
# Routed unit timed again with the current port budgets
# ============================================================================
# Runs in the flow's environment (make pnr-retime) on a unit whose flow has
# finished. The routed design and its extracted parasitics are those of the
# final report, and only the constraints are read anew from cvh_unit.sdc, so
# the result holds for the budget table and the constraints named in the
# report. Hold repair saw the same minimum delays, which the budget table does
# not set.

source $::env(SCRIPTS_DIR)/load.tcl

# A run that stops leaves no report of an earlier one
file delete -force $::env(REPORTS_DIR)/6_retime.rpt

set results $::env(RESULTS_DIR)
foreach file {6_final.odb 6_final.spef} {
  if { ![file exists $results/$file] } {
    error "retime.tcl: $results/$file is missing, the unit's flow has not finished"
  }
}

source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $results/6_final.odb
read_sdc $::env(SDC_FILE)
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Slack by corner
set budgets $::env(CVH_UNIT_BUDGETS)
set handle [open $::env(REPORTS_DIR)/6_retime.rpt w]
puts $handle "# corner setup_ws_ps hold_ws_ps setup_tns_ps hold_tns_ps"
puts $handle "budgets [lindex [exec sha1sum $budgets] 0]"
puts $handle "sdc [lindex [exec sha1sum $::env(SDC_FILE)] 0]"
foreach corner $::env(CORNERS) {
  puts $handle [format "corner %s %.2f %.2f %.2f %.2f" $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -min]]
}
close $handle

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1 \
  > $::env(REPORTS_DIR)/6_retime_paths.rpt
