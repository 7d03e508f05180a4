# ============================================================================
# crossing_mem.tcl
# Port timing of the memory sub-units at their crossings
# ============================================================================
# Run from the repository root after the synthesis step of make pnr for
# cvh_mem_rd, cvh_mem_wr and cvh_mem_flt, with CVH_PNR set to build/pnr
# (sta -no_init -no_splash -exit syn/pnr/crossing_mem.tcl). Each sub-unit is
# timed alone from the netlist that its layout starts from, at WC, with no
# delay outside its ports, so the boundary of every crossing is exact. A
# flattened netlist names the gates at the boundary after either side.

set pnr $::env(CVH_PNR)
set pdk $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set period 2604.0
suppress_msg 1212

# Ports of each sub-unit that meet another sub-unit of cvh_mem
set crossing_ports {
  cvh_mem_rd  {hold_la flt_look_hit poison_all}
  cvh_mem_wr  {flt_update_valid flt_update_fail flt_update_la flt_used flt_present flt_full}
  cvh_mem_flt {look_la look_hit update_valid update_fail update_la update_present update_full
               poison_all used}
}

foreach lib [concat [glob $pdk/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*] \
               [glob $pdk/fakeram7_*.lib $pdk/fakeregfile_*.lib]] {
  read_liberty $lib
}

# ----------------------------------------------------------------------------
# Worst time used on each side of a port
# ----------------------------------------------------------------------------
# From a flop to an output port: the arrival at the port. From an input port
# to a flop: the time from the port to the setup of the flop. From an input
# port to an output port: the delay through the unit.
proc used_of { paths } {
  set worst ""
  foreach path_end $paths {
    set used [expr {$::period - [get_property $path_end slack]}]
    if { $worst eq "" || $used > $worst } { set worst $used }
  }
  return $worst
}

proc show { value } {
  return [expr {$value eq "" ? "-" : [format "%.1f" $value]}]
}

puts [format "%-12s %-18s %-4s %10s %10s %10s" unit port dir "flop->port" "port->flop" "port->port"]
foreach {unit ports} $crossing_ports {
  read_verilog $pnr/$unit/results/asap7/$unit/base/1_2_yosys.v
  link_design $unit
  create_clock -name clk -period $period [get_ports clk]
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
  set_input_delay 0 -clock clk $inputs
  set_output_delay 0 -clock clk [all_outputs]
  set_false_path -from [get_ports rst_n]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
  set_load 2.0 [all_outputs]
  set flops [all_registers -edge_triggered]

  foreach name $ports {
    set port_list [get_ports -quiet $name]
    if { [llength $port_list] == 0 } {
      set port_list [get_ports "$name\[*\]"]
    }
    set direction [get_property [lindex $port_list 0] direction]
    set options {-path_delay max -group_path_count 100000 -endpoint_path_count 1}
    if { $direction eq "output" } {
      set from_flops [used_of [find_timing_paths {*}$options -from $flops -to $port_list]]
      set to_flops ""
      set through [used_of [find_timing_paths {*}$options -from $inputs -to $port_list]]
    } else {
      set from_flops ""
      set to_flops [used_of [find_timing_paths {*}$options -from $port_list -to $flops]]
      set through [used_of [find_timing_paths {*}$options -from $port_list -to [all_outputs]]]
    }
    puts [format "%-12s %-18s %-4s %10s %10s %10s" $unit $name [string range $direction 0 2] \
            [show $from_flops] [show $to_flops] [show $through]]
  }
}
