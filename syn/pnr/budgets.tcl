# ============================================================================
# budgets.tcl
# Port budgets of the layout units from the slice
# ============================================================================
# Run from the repository root with CVH_OUT set to the folder of the run by
# unit of syn/run_synth.sh (sta -no_init -no_splash -exit budgets.tcl). It
# writes CVH_BUDGETS, or else syn/pnr/budgets.sdc, which cvh_unit.sdc reads.
# make pnr-budgets runs both steps.

set out    $::env(CVH_OUT)
set period 2604.0
set result [expr {[info exists ::env(CVH_BUDGETS)] ? $::env(CVH_BUDGETS) : "syn/pnr/budgets.sdc"}]

# Slice port delays of cvh.sdc
set port_delay [expr {0.3 * $period}]

set units {
  cvh_ingress     u_ingress
  cvh_tracker     u_tracker
  cvh_sf          u_sf
  cvh_sf_store    u_sf_store
  cvh_recover     u_recover
  cvh_snoop       u_snoop
  cvh_egress      u_egress
  cvh_dsend       u_dsend
  cvh_mem_rd      u_mem/u_rd
  cvh_mem_wr      u_mem/u_wr
  cvh_mem_flt     u_mem/u_flt
  cvh_victim      u_victim
  cvh_databuf     u_databuf
  cvh_io_in       u_io_in
  cvh_hop_payload u_hop_payload
  cvh_hop_snpbuf  u_hop_snpbuf
  cvh_homeop      u_homeop
}

# ----------------------------------------------------------------------------
# Slice netlist with one module per unit
# ----------------------------------------------------------------------------
set pdk $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
suppress_msg 1212
foreach lib [concat [glob $out/../lib/*.lib] \
               [list $pdk/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
               [glob $pdk/fakeram7_*.lib $pdk/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $out/cvh_slice_units.v
link_design cvh_slice
read_sdc syn/cvh.sdc
set_false_path -from [get_ports rst_n]

# Pin properties are read only after a full timing update, because reading
# them from an unbuilt timing graph stopped OpenSTA with a segmentation fault
puts [format "slice worst slack %.1f ps" [sta::worst_slack -max]]

# ----------------------------------------------------------------------------
# Arrival and required time of the net on each unit pin
# ----------------------------------------------------------------------------
# A hierarchical pin joins its outer net (get_nets -of_objects) and its inner
# net (named as the pin). The walk follows a net through the hierarchy to the
# leaf pin or slice port that drives it, and to its leaf loads and slice
# output ports.
proc net_pins { net } {
  set result {}
  foreach pin [get_pins -quiet -of_objects $net] {
    set direction [get_property $pin direction]
    if { ![get_property $pin is_hierarchical] } {
      lappend result [list leaf $direction $pin]
    } else {
      lappend result [list down $direction [get_nets [get_full_name $pin]]]
    }
  }

  # The pin of the module that holds the net: an input drives it
  set name [get_full_name $net]
  if { [string first / $name] >= 0 } {
    foreach pin [get_pins -quiet $name] {
      set role [expr {[get_property $pin direction] eq "input" ? "output" : "input"}]
      lappend result [list up $role [get_nets -of_objects $pin]]
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    set role [expr {[get_property $port direction] eq "input" ? "output" : "input"}]
    lappend result [list port $role $port]
  }
  return $result
}

# Driver of a net: a leaf pin, or a slice input port
proc driver_on { net visited } {
  lappend visited [get_full_name $net]
  foreach item [net_pins $net] {
    lassign $item kind role object
    if { $role ne "output" } {
      continue
    }
    if { $kind eq "leaf" || $kind eq "port" } {
      return [list $kind $object]
    }
    if { [lsearch -exact $visited [get_full_name $object]] < 0 } {
      return [driver_on $object $visited]
    }
  }
  return {}
}

# Loads of a net: leaf if a leaf pin loads it, port if only slice output
# ports do, none if nothing does
proc loads_on { net visited } {
  lappend visited [get_full_name $net]
  set found none
  foreach item [net_pins $net] {
    lassign $item kind role object
    if { $role ne "input" } {
      continue
    }
    if { $kind eq "leaf" } {
      return leaf
    }
    if { $kind eq "port" } {
      set found port
    } elseif { [lsearch -exact $visited [get_full_name $object]] < 0 } {
      set below [loads_on $object $visited]
      if { $below eq "leaf" } {
        return leaf
      }
      if { $below eq "port" } {
        set found port
      }
    }
  }
  return $found
}

proc number { value } {
  return [expr {[string is double -strict $value] && abs($value) < 1e20 ? $value : ""}]
}

# Arrival, required time and the side that a slice port stands on (none,
# driver or load) of the net on a unit pin, or free for a net with no load
proc net_times { hier_pin } {
  set net [get_nets -of_objects $hier_pin]
  set driver [driver_on $net {}]
  if { $driver eq "" } {
    return {}
  }
  lassign $driver kind object
  if { $kind eq "port" } {
    set paths [find_timing_paths -from $object -path_delay max]
    set slack [expr {[llength $paths] ? [number [get_property [lindex $paths 0] slack]] : ""}]
    set arrival $::port_delay
    set required [expr {$slack eq "" ? $::period : $arrival + $slack}]
    return [list $arrival $required driver]
  }
  set arrival ""
  set required ""
  foreach edge {rise fall} {
    set a [number [get_property $object arrival_max_$edge]]
    set s [number [get_property $object slack_max_$edge]]
    if { $a eq "" } {
      continue
    }
    if { $arrival eq "" || $a > $arrival } {
      set arrival $a
    }
    if { $s ne "" } {
      set r [expr {$a + $s}]
      if { $required eq "" || $r < $required } {
        set required $r
      }
    }
  }
  if { $arrival eq "" } {
    return {}
  }
  if { $required eq "" } {
    set required $::period
  }
  set side [dict get {leaf none port load none free} [loads_on $net {}]]
  return [list $arrival $required $side]
}

# The time at which a net crosses the unit boundary: the arrival plus half of
# the slack. With one fraction for every net, a path that passes through a
# unit from one net to another keeps at least its own delay between the two
# crossings. At a slice port the unit takes the whole slack, because cvh.sdc
# already leaves the port's outside share.
proc crossing { arrival required side } {
  if { $side eq "free" } {
    return $::period
  }
  if { $side eq "driver" } {
    return $arrival
  }
  if { $side eq "load" } {
    return $required
  }
  return [expr {0.5 * ($arrival + $required)}]
}

# ----------------------------------------------------------------------------
# Budgets by port
# ----------------------------------------------------------------------------
# Every pin of a net gets the same crossing time. Untimed ports and bits are
# left out and keep the even split of cvh_unit.sdc, and a bit with no load
# leaves the whole period to its driver.
set handle [open $result w]
puts $handle "# ============================================================================"
puts $handle "# budgets.sdc"
puts $handle "# Port budgets of the layout units, generated by budgets.tcl"
puts $handle "# ============================================================================"
puts $handle "# Generated by make pnr-budgets from the slice at the layout sizes; do not edit."
puts $handle "# unit port direction max-delay-ps arrival-ps required-ps"
puts $handle "set unit_budgets {"

foreach {unit instance} $units {
  set groups [dict create]
  foreach pin [get_pins $instance/*] {
    set name [string range [get_full_name $pin] [string length $instance/] end]
    if { $name eq "clk" || $name eq "rst_n" } {
      continue
    }
    regsub {\[[0-9]+\]$} $name {} port
    dict lappend groups $port [list $name [get_property $pin direction]]
  }
  set count 0
  foreach port [lsort [dict keys $groups]] {
    set bits [dict get $groups $port]
    set direction [lindex $bits 0 1]
    set times {}
    foreach bit $bits {
      set bit_times [net_times [get_pins $instance/[lindex $bit 0]]]
      if { $bit_times ne "" } {
        lappend times [list [lindex $bit 0] {*}$bit_times]
      }
    }
    if { [llength $times] == 0 } {
      continue
    }

    # One budget for the port where every bit has the same delay, one for
    # each bit otherwise. A shared budget taken as the worst of the bits would
    # shorten the time of a path from an input bit to an output bit of one
    # unit.
    set entries {}
    foreach item $times {
      set t [crossing {*}[lrange $item 1 3]]
      set delay [expr {ceil($direction eq "input" ? $t : $period - $t)}]
      lappend entries [list [lindex $item 0] $delay {*}[lrange $item 1 2]]
    }
    set delays [lsort -unique [lmap entry $entries {lindex $entry 1}]]
    if { [llength $delays] == 1 } {
      set pattern [expr {[regexp {\[[0-9]+\]$} [lindex $bits 0 0]] ? "$port\[*\]" : $port}]
      set a [tcl::mathfunc::max {*}[lmap item $times {lindex $item 1}]]
      set r [tcl::mathfunc::min {*}[lmap item $times {lindex $item 2}]]
      set entries [list [list $pattern [lindex $delays 0] $a $r]]
    }

    # Both delays round up, so the times left to the two sides never add up
    # to more than the period
    foreach entry $entries {
      lassign $entry name delay a r
      puts $handle [format "  %-16s %-36s %-3s %7.0f %7.1f %7.1f" $unit [list $name] \
                      [expr {$direction eq "input" ? "in" : "out"}] $delay $a $r]
      incr count
    }
  }
  puts "$unit: $count budgets"
}
puts $handle "}"
close $handle
puts "wrote $result"
