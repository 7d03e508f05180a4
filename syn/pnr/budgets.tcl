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

set pdk $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
suppress_msg 1212
foreach lib [concat [glob $out/../lib/*.lib] \
               [list $pdk/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
               [glob $pdk/fakeram7_*.lib $pdk/fakeregfile_*.lib]] {
  read_liberty $lib
}

# ----------------------------------------------------------------------------
# Inputs and outputs joined inside each unit
# ----------------------------------------------------------------------------
# Each unit's module is linked on its own, and every input in the fan-in of an
# output makes a pair. The network is read again for each unit, because
# linking a design drops the modules that were read.
set unit_pairs [dict create]
foreach {unit instance} $units {
  read_verilog $out/cvh_slice_units.v
  link_design "$unit\$cvh_slice.[string map {/ .} $instance]"
  set inputs [dict create]
  foreach port [all_inputs] {
    dict set inputs [get_full_name $port] 1
  }
  set pairs {}
  foreach port [all_outputs] {
    foreach pin [get_fanin -to $port -flat -startpoints_only] {
      set name [get_full_name $pin]
      if { [dict exists $inputs $name] && $name ne "clk" && $name ne "rst_n" } {
        lappend pairs [list $name [get_full_name $port]]
      }
    }
  }
  dict set unit_pairs $unit $pairs
  puts "$unit: [llength $pairs] input-output pairs joined inside the unit"
}

# ----------------------------------------------------------------------------
# Slice netlist with one module per unit
# ----------------------------------------------------------------------------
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

# Arrival, required time, the side that a slice port stands on (none, driver
# or load, or free for a net with no load) and the name of the driver of the
# net on a unit pin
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
    return [list $arrival $required driver [get_full_name $object]]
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
  return [list $arrival $required $side [get_full_name $object]]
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
# Crossing time of every net on a unit pin
# ----------------------------------------------------------------------------
# Every pin of a net gets the same crossing time, kept by the net's driver.
# Untimed ports and bits are left out and keep the even split of
# cvh_unit.sdc, and a bit with no load leaves the whole period to its driver.
set pins {}
set nets [dict create]
foreach {unit instance} $units {
  foreach pin [get_pins $instance/*] {
    set name [string range [get_full_name $pin] [string length $instance/] end]
    if { $name eq "clk" || $name eq "rst_n" } {
      continue
    }
    set times [net_times $pin]
    if { $times eq "" } {
      continue
    }
    lassign $times arrival required side key
    lappend pins [list $unit $name [get_property $pin direction] $key]
    dict set nets $key [list $arrival $required [crossing $arrival $required $side]]
  }
}

# ----------------------------------------------------------------------------
# Paths through a unit
# ----------------------------------------------------------------------------
# Half of each net's slack leaves a path from an input to an output of one
# unit no more than its own delay in the slice, and the layout adds the port
# buffers and wires at both ends. Where the two crossings of such a path are
# closer than its delay plus a pad, both move apart by half of the shortfall,
# within the times of their nets, so the units at the two ends give up part of
# their share. The paths are the worst through the unit to each endpoint, and
# the worst through each input and output that the unit joins. The worst paths
# by endpoint leave out pairs that are never the worst to their endpoint. A
# pair is timed only where its crossings are closer than the arrival at the
# output less the arrival at the input, plus the pad, because no path through
# it can be longer.
set pad 150.0
set through {}
foreach {unit instance} $units {
  set unit_inputs {}
  set unit_outputs {}
  foreach pin [get_pins $instance/*] {
    set name [string range [get_full_name $pin] [string length $instance/] end]
    if { $name eq "clk" || $name eq "rst_n" } {
      continue
    }
    if { [get_property $pin direction] eq "input" } {
      lappend unit_inputs $pin
    } else {
      lappend unit_outputs $pin
    }
  }
  if { [llength $unit_inputs] == 0 || [llength $unit_outputs] == 0 } {
    continue
  }
  set found 0
  foreach path_end [find_timing_paths -path_delay max -through $unit_inputs \
                      -through $unit_outputs -group_path_count 100000 \
                      -endpoint_path_count 8 -unique_paths_to_endpoint] {
    set entry ""
    set exit ""
    set before ""
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      set inside [string match "$instance/*" [get_full_name $pin]]
      if { $inside && $entry eq "" && $before ne "" } {
        set entry $before
      }
      if { $inside } {
        set exit [list [get_full_name $pin] [get_property $point arrival]]
      } elseif { $entry ne "" } {
        break
      }
      set before [list [get_full_name $pin] [get_property $point arrival]]
    }
    if { $entry eq "" || $exit eq "" } {
      continue
    }
    lassign $entry key_in arrival_in
    lassign $exit key_out arrival_out
    if { [dict exists $nets $key_in] && [dict exists $nets $key_out] } {
      lappend through [list [expr {$arrival_out - $arrival_in}] $key_in $key_out]
      incr found
    }
  }
  puts "$unit: $found worst paths through the unit"
}

foreach {unit instance} $units {
  set keys [dict create]
  foreach item $pins {
    lassign $item pin_unit name direction key
    if { $pin_unit eq $unit } {
      dict set keys $name $key
    }
  }

  set timed 0
  set found 0
  foreach pair [dict get $unit_pairs $unit] {
    lassign $pair name_in name_out
    if { ![dict exists $keys $name_in] || ![dict exists $keys $name_out] } {
      continue
    }
    lassign [dict get $nets [dict get $keys $name_in]] arrival_in required_in t_in
    lassign [dict get $nets [dict get $keys $name_out]] arrival_out required_out t_out
    if { $t_out - $t_in >= $arrival_out - $arrival_in + $pad } {
      continue
    }
    incr timed
    set path_end [lindex [find_timing_paths -path_delay max -through [get_pins $instance/$name_in] \
                            -through [get_pins $instance/$name_out]] 0]
    if { $path_end eq "" } {
      continue
    }
    set entry ""
    set exit ""
    set before ""
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      set inside [string match "$instance/*" [get_full_name $pin]]
      if { $inside && $entry eq "" && $before ne "" } {
        set entry $before
      }
      if { $inside } {
        set exit [list [get_full_name $pin] [get_property $point arrival]]
      } elseif { $entry ne "" } {
        break
      }
      set before [list [get_full_name $pin] [get_property $point arrival]]
    }
    if { $entry eq "" || $exit eq "" } {
      continue
    }
    lassign $entry key_in path_arrival_in
    lassign $exit key_out path_arrival_out
    if { [dict exists $nets $key_in] && [dict exists $nets $key_out] } {
      lappend through [list [expr {$path_arrival_out - $path_arrival_in}] $key_in $key_out]
      incr found
    }
  }
  puts "$unit: $timed pairs timed, $found paths through the unit"
}

set moved 0
foreach item [lsort -real -decreasing -index 0 $through] {
  lassign $item delay key_in key_out
  lassign [dict get $nets $key_in] arrival_in required_in t_in
  lassign [dict get $nets $key_out] arrival_out required_out t_out
  set short [expr {$delay + $pad - ($t_out - $t_in)}]
  if { $short <= 0 } {
    continue
  }
  set earlier [expr {min(0.5 * $short, $t_in - $arrival_in)}]
  set later [expr {min($short - $earlier, $required_out - $t_out)}]
  dict set nets $key_in [list $arrival_in $required_in [expr {$t_in - $earlier}]]
  dict set nets $key_out [list $arrival_out $required_out [expr {$t_out + $later}]]
  incr moved
}
puts "$moved paths through a unit widened"

set left 0
foreach item $through {
  lassign $item delay key_in key_out
  set t_in [lindex [dict get $nets $key_in] 2]
  set t_out [lindex [dict get $nets $key_out] 2]
  if { $t_out - $t_in < $delay + $pad - 0.05 } {
    incr left
  }
}
puts "$left paths through a unit keep less than their delay and the pad"

# ----------------------------------------------------------------------------
# Budgets by port
# ----------------------------------------------------------------------------
# One budget for a port where every bit has the same delay, one for each bit
# otherwise. A budget shared as the worst of the bits would shorten the time
# of a path from an input bit to an output bit of one unit. Both delays round
# up, so the times left to the two sides never add up to more than the period.
set handle [open $result w]
puts $handle "# ============================================================================"
puts $handle "# budgets.sdc"
puts $handle "# Port budgets of the layout units, generated by budgets.tcl"
puts $handle "# ============================================================================"
puts $handle "# Generated by make pnr-budgets from the slice at the layout sizes; do not edit."
puts $handle "# unit port direction max-delay-ps arrival-ps required-ps"
puts $handle "set unit_budgets {"

set ports [dict create]
foreach item $pins {
  lassign $item unit name direction key
  regsub {\[[0-9]+\]$} $name {} port
  lassign [dict get $nets $key] arrival required t
  set delay [expr {ceil($direction eq "input" ? $t : $period - $t)}]
  dict lappend ports [list $unit $port $direction] [list $name $delay $arrival $required]
}
set counts [dict create]
foreach group [lsort [dict keys $ports]] {
  lassign $group unit port direction
  set entries [dict get $ports $group]
  if { [llength [lsort -unique [lmap entry $entries {lindex $entry 1}]]] == 1 } {
    set first [lindex $entries 0 0]
    set pattern [expr {[regexp {\[[0-9]+\]$} $first] ? "$port\[*\]" : $port}]
    set latest [tcl::mathfunc::max {*}[lmap entry $entries {lindex $entry 2}]]
    set earliest [tcl::mathfunc::min {*}[lmap entry $entries {lindex $entry 3}]]
    set entries [list [list $pattern [lindex $entries 0 1] $latest $earliest]]
  }
  foreach entry $entries {
    lassign $entry name delay arrival required
    puts $handle [format "  %-16s %-36s %-3s %7.0f %7.1f %7.1f" $unit [list $name] \
                    [expr {$direction eq "input" ? "in" : "out"}] $delay $arrival $required]
    dict incr counts $unit
  }
}
puts $handle "}"
close $handle
dict for {unit count} $counts {
  puts "$unit: $count budgets"
}

# Smallest margin of each unit: the time that a budget leaves beyond the
# unit's own use in the slice. A port whose net the unit takes whole (a slice
# port or a net with no load) has no margin and is not counted.
set margins [dict create]
foreach item $pins {
  lassign $item unit name direction key
  lassign [dict get $nets $key] arrival required t
  if { $direction eq "input" } {
    set margin [expr {$required - ceil($t)}]
  } else {
    set margin [expr {$period - ceil($period - $t) - $arrival}]
  }
  if { abs($margin) < 0.5 } {
    continue
  }
  if { ![dict exists $margins $unit] || $margin < [lindex [dict get $margins $unit] 0] } {
    dict set margins $unit [list $margin $name]
  }
}
dict for {unit margin} $margins {
  puts [format "%s: smallest margin %.0f ps at %s" $unit {*}$margin]
}
puts "wrote $result"
