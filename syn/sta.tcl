# ============================================================================
# sta.tcl
# Setup timing of a mapped slice or top level
# ============================================================================

set out $::env(CVH_OUT)
set mode slice
if {[info exists ::env(CVH_TOP_GLUE)] && $::env(CVH_TOP_GLUE)} {
  set mode glue
}
if {[info exists ::env(CVH_WHOLE_TOP)] && $::env(CVH_WHOLE_TOP)} {
  set mode whole
}
set path_count 20000
if {[info exists ::env(CVH_PATH_COUNT)]} {
  set path_count $::env(CVH_PATH_COUNT)
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The ASAP7 libraries put timing groups on output pins, which is harmless
suppress_msg 1212

foreach lib [concat $::env(CVH_STD_LIBS) $::env(CVH_RAM_LIBS)] {
  read_liberty $lib
}
switch $mode {
  slice {
    read_verilog $out/cvh_slice.v
    link_design cvh_slice
  }
  glue {
    read_verilog $out/cvh_top.v
    read_verilog $out/slices.v
    link_design cvh_top
  }
  whole {
    # The slice netlist is linked under each of the eight instances
    read_verilog $::env(CVH_SLICE_NETLIST)
    read_verilog $::env(CVH_TOP_NETLIST)
    link_design cvh_top
  }
}
read_sdc $::env(CVH_ROOT)/syn/cvh.sdc

# The reset tree is built at placement, and the unbuffered rst_n net would
# otherwise dominate every report, so reset paths are left untimed here.
set_false_path -from [get_ports rst_n]

puts "instances [llength [get_cells -hierarchical *]]"

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
report_units
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "failing endpoints [sta::endpoint_violation_count max]"

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 > $out/worst_paths.txt

# ----------------------------------------------------------------------------
# Units of a pin
# ----------------------------------------------------------------------------
# Flattened cell names keep the instance path of the RTL, so the unit is the
# first instance name (u_tracker, u_regs), or the second below a generate
# block (g_err[3].u_err). A name with no instance part is a port.
proc unit_of {pin} {
  set name [string map {\\ {}} [get_full_name $pin]]
  set prefix top
  if {[regexp {^g_slice\[([0-9]+)\]\.u_slice/(.*)$} $name -> index rest]} {
    set prefix slice
    set name $rest
  } elseif {$::mode eq "slice"} {
    set prefix slice
  }
  set slash [string last / $name]
  if {$slash < 0} {
    return "$prefix port"
  }
  set parts [split [string range $name 0 [expr {$slash - 1}]] .]
  set first [lindex $parts 0]
  if {[string match g_* $first] && [llength $parts] > 2 && [string match u_* [lindex $parts 1]]} {
    set first [lindex $parts 1]
  }
  regsub {\[[0-9]+\]$} $first {} first
  if {![string match u_* $first]} {
    return "$prefix logic"
  }
  return "$prefix $first"
}

# ----------------------------------------------------------------------------
# Worst endpoints and paths by unit
# ----------------------------------------------------------------------------
set paths [find_timing_paths -path_delay max -group_path_count $path_count \
             -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]

set handle [open $out/worst_endpoints.txt w]
puts $handle [format "%-8s %-6s %-48s %s" slack depth startpoint endpoint]
set worst {}
set count {}
set listed 0
foreach path_end $paths {
  set slack [get_property $path_end slack]
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  if {$listed < 20} {
    set points [llength [get_property $path_end points]]
    puts $handle [format "%-8.1f %-6d %-48s %s" $slack [expr {($points - 2) / 2}] \
      [get_full_name $start] [get_full_name $end]]
    incr listed
  }
  set key "[unit_of $start]\t[unit_of $end]"
  if {![dict exists $worst $key] || $slack < [dict get $worst $key]} {
    dict set worst $key $slack
  }
  dict incr count $key
}
close $handle

set handle [open $out/paths_by_unit.txt w]
puts $handle "# worst $path_count endpoints, one path each, grouped by start and end unit"
puts $handle [format "%-26s %-26s %9s %9s" start end slack endpoints]
set rows {}
dict for {key slack} $worst {
  lappend rows [list $key $slack]
}
foreach row [lsort -real -index 1 $rows] {
  lassign [split [lindex $row 0] \t] from to
  puts $handle [format "%-26s %-26s %9.1f %9d" $from $to [lindex $row 1] \
    [dict get $count [lindex $row 0]]]
}
close $handle
puts "paths by unit: [llength $paths] endpoints in $out/paths_by_unit.txt"

# ----------------------------------------------------------------------------
# Paths across the slice boundary
# ----------------------------------------------------------------------------
# Worst paths through the port pins of each slice instance, whatever their
# slack, so that every slice to top-level path group is seen once.
if {$mode eq "whole"} {
  set handle [open $out/slice_boundary.txt w]
  puts $handle [format "%-6s %-9s %-8s %-22s %-22s %-48s %s" \
    slice direction slack "start unit" "end unit" startpoint endpoint]
  for {set k 0} {$k < 8} {incr k} {
    set slice_pins [get_pins "g_slice\\\[$k\\\].u_slice/*"]
    foreach direction {input output} {
      set through {}
      foreach pin $slice_pins {
        if {[get_property $pin direction] eq $direction && ![string match */clk [get_full_name $pin]]} {
          lappend through $pin
        }
      }
      set boundary [find_timing_paths -path_delay max -through $through \
                      -group_path_count 10 -endpoint_path_count 1 -unique_paths_to_endpoint]
      foreach path_end $boundary {
        set start [get_property $path_end startpoint]
        set end [get_property $path_end endpoint]
        puts $handle [format "%-6d %-9s %-8.1f %-22s %-22s %-48s %s" $k $direction \
          [get_property $path_end slack] [unit_of $start] [unit_of $end] \
          [get_full_name $start] [get_full_name $end]]
      }
    }
  }
  close $handle
}

report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -slack_max 0 -format json > $out/failing.json
