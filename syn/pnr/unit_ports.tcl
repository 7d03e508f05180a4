# ============================================================================
# unit_ports.tcl
# Port-to-port paths of one synthesized slice unit
# ============================================================================
# Run from the repository root on the netlist of the flow's synthesis step,
# with DESIGN_NAME set to the unit and CVH_NETLIST to its 1_2_yosys.v
# (sta -no_init -no_splash -exit syn/pnr/unit_ports.tcl). A path that runs
# from an input to an output without a register must fit between the budgets
# of its two ports in budgets.sdc.

set unit $::env(DESIGN_NAME)
set pdk $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
suppress_msg 1212
foreach lib [concat \
               [glob $pdk/asap7sc7p5t_AO_RVT_SS_*.lib.gz $pdk/asap7sc7p5t_INVBUF_RVT_SS_*.lib.gz \
                  $pdk/asap7sc7p5t_OA_RVT_SS_*.lib.gz $pdk/asap7sc7p5t_SIMPLE_RVT_SS_*.lib.gz] \
               [list $pdk/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
               [glob $pdk/fakeram7_*.lib $pdk/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $::env(CVH_NETLIST)
link_design $unit
read_sdc syn/pnr/cvh_unit.sdc

# ----------------------------------------------------------------------------
# Whole unit
# ----------------------------------------------------------------------------
puts [format "unit %s cells %d setup_ws_ps %.1f" $unit \
        [llength [get_cells -hierarchical *]] [sta::worst_slack -max]]

# ----------------------------------------------------------------------------
# Input to output
# ----------------------------------------------------------------------------
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set paths [find_timing_paths -path_delay max -from $inputs -to [all_outputs] \
             -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint]
if { [llength $paths] == 0 } {
  puts "unit $unit port_to_port none"
}
foreach path_end $paths {
  set points [get_property $path_end points]
  set start [get_property [lindex $points 0] arrival]
  set end [get_property [lindex $points end] arrival]
  puts [format "unit %s port_to_port %.1f slack %.1f from %s to %s" $unit \
          [expr {$end - $start}] [get_property $path_end slack] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
}

report_checks -path_delay max -from $inputs -to [all_outputs] -format full -digits 1
