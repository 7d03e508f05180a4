# ============================================================================
# sta.tcl
# Setup timing of the mapped slice
# ============================================================================

set out $::env(CVH_OUT)
set top cvh_slice
if {[info exists ::env(CVH_TOP_GLUE)] && $::env(CVH_TOP_GLUE)} {
  set top cvh_top
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The ASAP7 libraries put timing groups on output pins, which is harmless
suppress_msg 1212

foreach lib [concat $::env(CVH_STD_LIBS) $::env(CVH_RAM_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
if {$top eq "cvh_top"} {
  read_verilog $out/slices.v
}
link_design $top
read_sdc $::env(CVH_ROOT)/syn/cvh.sdc

# The reset tree is built at placement, and the unbuffered rst_n net would
# otherwise dominate every report, so reset paths are left untimed here.
set_false_path -from [get_ports rst_n]

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_units
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "failing endpoints [sta::endpoint_violation_count max]"

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 > $out/worst_paths.txt

# Worst endpoints with start point and logic depth in cells
set handle [open $out/worst_endpoints.txt w]
puts $handle [format "%-8s %-6s %-48s %s" slack depth startpoint endpoint]
foreach path_end [find_timing_paths -path_delay max -group_path_count 20 \
                    -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set points [llength [get_property $path_end points]]
  puts $handle [format "%-8.1f %-6d %-48s %s" \
    [get_property $path_end slack] [expr {($points - 2) / 2}] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $handle

report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -slack_max 0 -format json > $out/failing.json
