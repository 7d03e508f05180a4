# ============================================================================
# retime.tcl
# Routed unit timed again and checked for open nets
# ============================================================================
# Runs in the flow's environment (make pnr-retime) on a unit whose flow has
# finished. The routed design and its extracted parasitics are those of the
# final report, and only the constraints are read anew from cvh_unit.sdc, so
# the result holds for the budget table and the constraints named in the
# report. Hold repair saw the same minimum delays, which the budget table does
# not set. The extracted parasitics also show every signal net whose routing
# leaves a pin off or is missing.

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

# Open signal nets
# OpenSTA walks the resistors of each driver's extracted network, and a load
# that the walk does not reach is a pin that the routing leaves off. A driver
# with loads and no network at all has no wire. The listing is kept in the
# log, and a line that does not parse stops the script.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
puts $annotation
set section ""
set found(unannotated) -1
set found(partial) -1
set drivers(unannotated) {}
set drivers(partial) {}
foreach line [split $annotation "\n"] {
  if { [regexp {^Found (\d+) unannotated drivers\.$} $line -> count] } {
    set section unannotated
    set found($section) $count
  } elseif { [regexp {^Found (\d+) partially unannotated drivers\.$} $line -> count] } {
    set section partial
    set found($section) $count
  } elseif { $section ne "" && [regexp {^ (\S.*)$} $line -> name] } {
    lappend drivers($section) $name
  } elseif { $section eq "partial" && [regexp {^  \S} $line] } {
    continue
  } elseif { [string trim $line] ne "" } {
    error "retime.tcl: unparsed line of report_parasitic_annotation: $line"
  }
}
foreach section {unannotated partial} {
  if { $found($section) < 0 } {
    error "retime.tcl: report_parasitic_annotation gives no count of $section drivers"
  }
  if { $found($section) != [llength $drivers($section)] } {
    error "retime.tcl: report_parasitic_annotation lists [llength $drivers($section)]\
      $section drivers of $found($section)"
  }
}

# Drivers of a net without a load, such as an unused flip-flop output, have
# no wire and are left out
set unrouted 0
foreach name $drivers(unannotated) {
  set pin [sta::find_pin $name]
  if { $pin eq "NULL" } {
    error "retime.tcl: driver $name of report_parasitic_annotation not found"
  }
  set pins [$pin connected_pin_iterator]
  while { [$pins has_next] } {
    if { [[$pins next] is_load] } {
      incr unrouted
      break
    }
  }
  $pins finish
}

# Endpoints without a timing constraint, such as a port without a budget or
# a flop outside the clock. Each one would pass untimed.
sta::redirect_string_begin
check_setup -unconstrained_endpoints
set check [sta::redirect_string_end]
puts $check
set unconstrained 0
foreach line [split $check "\n"] {
  if { [regexp {^Warning: There (?:are|is) (\d+) unconstrained endpoints?\.$} $line -> count] } {
    set unconstrained $count
  } elseif { [string trim $line] ne "" } {
    error "retime.tcl: unparsed line of check_setup: $line"
  }
}

# Slack by corner, with four decimals so that a slack just below zero keeps
# its sign
set budgets $::env(CVH_UNIT_BUDGETS)
set handle [open $::env(REPORTS_DIR)/6_retime.rpt w]
puts $handle "# corner setup_ws_ps hold_ws_ps setup_tns_ps hold_tns_ps"
puts $handle "budgets [lindex [exec sha1sum $budgets] 0]"
puts $handle "sdc [lindex [exec sha1sum $::env(SDC_FILE)] 0]"
foreach clock [all_clocks] {
  puts $handle [format "clock %s %.4f" [get_name $clock] [get_property $clock period]]
}
foreach corner $::env(CORNERS) {
  puts $handle [format "corner %s %.4f %.4f %.4f %.4f" $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -min]]
}
puts $handle "open partly_routed [llength $drivers(partial)] unrouted $unrouted"
puts $handle "unconstrained $unconstrained"
close $handle

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1 \
  > $::env(REPORTS_DIR)/6_retime_paths.rpt
