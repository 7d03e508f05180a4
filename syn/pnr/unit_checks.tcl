# ============================================================================
# unit_checks.tcl
# Slack by corner and unrouted nets after routing
# ============================================================================
# Runs as the flow's POST_FINAL_REPORT_TCL on the routed design with its
# extracted parasitics. report.py reads the count of nets without a wire and
# takes slack from the later timing of retime.tcl. The slack lines here are
# the flow's own view of the same design.

set handle [open $::env(REPORTS_DIR)/6_unit_checks.rpt w]
puts $handle "# corner setup_ws_ps hold_ws_ps setup_tns_ps hold_tns_ps"
foreach corner $::env(CORNERS) {
  puts $handle [format "corner %s %.2f %.2f %.2f %.2f" $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -min]]
}

# Signal nets with two or more pins and no wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $handle "nets signal $signal_nets unrouted $unrouted"
close $handle
