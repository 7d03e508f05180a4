# ============================================================================
# crossing.tcl
# Paths between cvh_sf and cvh_sf_store in the flat slice
# ============================================================================
# Run from the repository root with CVH_OUT set to the layout-configuration
# folder of make synth-layout (sta -no_init -no_splash -exit crossing.tcl).
# For the worst path to every endpoint of one unit that starts in the other,
# it prints the arrival at the last pin of a cell named after the starting
# unit (before) and the rest of the path with setup (after). Synthesis
# flattens the slice before mapping, so cells at the boundary may carry either
# unit's name, and the split is read from the path report where it does not
# follow the RTL.

set out $::env(CVH_OUT)
set libdir [file dirname $out]/lib
set pdk $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
suppress_msg 1212
foreach lib [concat [glob $libdir/*.lib] \
               [list $pdk/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
               [glob $pdk/fakeram7_*.lib $pdk/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $out/cvh_slice.v
link_design cvh_slice
read_sdc syn/cvh.sdc
set_false_path -from [get_ports rst_n]
set period 2604.0

proc unit_of { pin } {
  set name [get_full_name $pin]
  if { [string match "u_sf_store.*" $name] } { return store }
  if { [string match "u_sf.*" $name] } { return sf }
  return other
}

foreach {from to} {store sf sf store} {
  set from_cells [get_cells [expr {$from eq "sf" ? "u_sf.*" : "u_sf_store.*"}]]
  set to_cells [get_cells [expr {$to eq "sf" ? "u_sf.*" : "u_sf_store.*"}]]
  puts "== $from -> $to: worst path per endpoint"
  puts [format "%-8s %-8s %-8s %-8s %-60s %-60s %s" slack used before after \
          startpoint endpoint "crossing pin"]
  foreach path_end [find_timing_paths -path_delay max -from $from_cells \
                      -to $to_cells -group_path_count 100000 \
                      -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set slack [get_property $path_end slack]
    set used [expr {$period - $slack}]
    set before ""
    set cross ""
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if { [unit_of $pin] eq $from } {
        set before [get_property $point arrival]
        set cross [get_full_name $pin]
      } elseif { $before ne "" } {
        break
      }
    }
    if { $before eq "" } { continue }
    puts [format "%-8.1f %-8.1f %-8.1f %-8.1f %-60s %-60s %s" $slack $used $before \
            [expr {$used - $before}] \
            [get_full_name [get_property $path_end startpoint]] \
            [get_full_name [get_property $path_end endpoint]] $cross]
  }
}
