# ============================================================================
# cvh_unit.sdc
# Clock and port budgets of one layout unit
# ============================================================================
# An input delay is the part of the period that the neighbour uses before the
# port, an output delay the part it uses after it.

set clk_period 2604
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

set inputs [delete_from_list [all_inputs] $clk_port]
set outputs [all_outputs]

# Every delay is taken from the clock at one of the unit's own flops
# (-reference_pin) rather than from the ideal clock, because the neighbour's
# flops sit on the same slice clock tree. Without it, hold at every input
# would have to cover this unit's whole insertion delay.
#
# The reference is a flop, never a RAM macro (fakeram7, fakeregfile). A macro
# has its own branch of the clock tree with a different insertion delay, and
# in cvh_sf_store the first register was a macro, which moved every budget of
# the unit by the skew between the two branches.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference $pin
    break
  }
}
if { $reference eq "" } {
  error "cvh_unit.sdc: no flop to take the port delays from"
}

# Slice units. Each port of a unit meets a net of the slice, and the unit may
# use the time up to that net's crossing time (inputs) or from it (outputs).
# budgets.sdc gives the crossing time of every timed port, taken from the
# slice synthesized with one module per unit, so the two sides of every
# crossing add up to the period. A port without a timed path there takes an
# even split. The reset input keeps the 30 % that cvh.sdc leaves outside the
# slice, because it comes from the slice port.
source $::env(CVH_UNIT_BUDGETS)
set unit [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]

set half_period [expr {0.5 * $clk_period}]
set_input_delay -max $half_period -clock clk -reference_pin $reference $inputs
set_output_delay -max $half_period -clock clk -reference_pin $reference $outputs
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $reference \
  [get_ports -quiet rst_n]

# Top-level units. cvh_err (one per slice) and cvh_regs sit beside the slices
# in cvh_top, whose ports have the 30 % delays of cvh.sdc. A port on a
# top-level port keeps those 30 %, a port on a slice port takes the 70 % that
# cvh.sdc leaves the slice, and a port between the two units takes half the
# period. inj_arm and inj_slices reach the slices, and inj_done comes back,
# through a few gates of cvh_top, which are given 5 % of the period. Every
# port must have exactly one rule.
# unit direction ports fraction-of-period
set top_budgets {
  cvh_err   in   {init_done err_reports* status_*}                     0.70
  cvh_err   in   {win_*}                                               0.50
  cvh_err   out  {win_rdata* err_event*}                               0.50
  cvh_regs  in   {s_apb_*}                                             0.30
  cvh_regs  out  {s_apb_* irq_*}                                       0.30
  cvh_regs  in   {slice_init_done*}                                    0.70
  cvh_regs  in   {err_event* win_rdata*}                               0.50
  cvh_regs  out  {win_*}                                               0.50
  cvh_regs  out  {scrub_* timeout_* mem_retry* inj_target* inj_double
                  inj_repeat inj_random inj_interval* inj_bit* inj_word*} 0.70
  cvh_regs  out  {inj_arm inj_slices*}                                 0.75
  cvh_regs  in   {inj_done}                                            0.75
}

set budget_count 0
set budgeted [dict create]
foreach {budget_unit direction patterns fraction} $top_budgets {
  if { $budget_unit ne $unit } {
    continue
  }
  foreach pattern $patterns {
    set ports [get_ports -quiet -filter "direction == ${direction}put" $pattern]
    if { [llength $ports] == 0 } {
      error "cvh_unit.sdc: no $direction port of $unit matches '$pattern'"
    }
    foreach port $ports {
      set name [get_full_name $port]
      if { [dict exists $budgeted $name] } {
        error "cvh_unit.sdc: port $name of $unit has two budgets"
      }
      dict set budgeted $name 1
    }
    set delay [expr {$fraction * $clk_period}]
    if { $direction eq "in" } {
      set_input_delay -max $delay -clock clk -reference_pin $reference $ports
    } else {
      set_output_delay -max $delay -clock clk -reference_pin $reference $ports
    }
    incr budget_count
  }
}
if { $budget_count > 0 } {
  foreach port [concat $inputs $outputs] {
    set name [get_full_name $port]
    if { $name ne "rst_n" && ![dict exists $budgeted $name] } {
      error "cvh_unit.sdc: port $name of $unit has no budget"
    }
  }
}

# Slice units from the table. A table port that matches no port of the unit
# stops the run, because its budget would be lost.
foreach {budget_unit pattern direction delay arrival required} $unit_budgets {
  if { $budget_unit ne $unit } {
    continue
  }
  set ports [get_ports -quiet $pattern]
  if { [llength $ports] == 0 } {
    error "cvh_unit.sdc: budget port '$pattern' of $unit matches no port"
  }
  if { $direction eq "in" } {
    set_input_delay -max $delay -clock clk -reference_pin $reference $ports
  } else {
    set_output_delay -max $delay -clock clk -reference_pin $reference $ports
  }
  incr budget_count
}
if { $budget_count == 0 } {
  error "cvh_unit.sdc: no port budgets for unit '$unit'"
}

# Min input: 0 ps, a neighbour's flop may drive the port through wire only,
#   and its clock-to-q is left as margin for skew between the two units.
set_input_delay -min 0 -clock clk -reference_pin $reference $inputs
# Min output: 0 ps, the neighbour may capture the port in a flop through wire
#   only, with its hold time covered by this unit's clock-to-q.
set_output_delay -min 0 -clock clk -reference_pin $reference $outputs

# Input transition and load as a neighbour's cell and pin in the same slice
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs
