# ============================================================================
# cvh_unit.sdc
# Clock and port budgets of one slice unit
# ============================================================================
# Every port of a unit meets a neighbouring unit of the same slice. An input
# delay is the part of the period that the neighbour uses before the port, an
# output delay the part it uses after it.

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

# Max input: the neighbour's clock-to-q and output logic take up to 30% of the
#   period (781 ps), the split that make synth uses at the slice ports.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $reference $inputs
# Min input: 0 ps, a neighbour's flop may drive the port through wire only,
#   and its clock-to-q is left as margin for skew between the two units.
set_input_delay -min 0 -clock clk -reference_pin $reference $inputs
# Max output: the neighbour's input logic and setup take up to 30% (781 ps).
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $reference $outputs
# Min output: 0 ps, the neighbour may capture the port in a flop through wire
#   only, with its hold time covered by this unit's clock-to-q.
set_output_delay -min 0 -clock clk -reference_pin $reference $outputs

# Input transition and load as a neighbour's cell and pin in the same slice
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# ----------------------------------------------------------------------------
# Crossings between cvh_sf and cvh_sf_store without a register
# ----------------------------------------------------------------------------
# Three paths run from one unit into the other with no register between: the
# P2 row (store rd_data into the pipeline's decode and correction), the P4
# row (the pipeline's row_wr_valid and row_wr_data into the store's write
# queue) and the queue counts (store queue_count into the pipeline's P0). Each
# budget is the time the side used in the worst such path of the flat slice
# at the layout configuration (make synth-layout, read with
# syn/pnr/crossing.tcl) plus half of that path's slack, so the two sides of a
# crossing add up to the period. See README "Layout".
#   path        flat use  slack   store side        pipeline side
#   P2 row      1384.4    1219.6  626.1 -> 1236    758.3 -> 1368
#   P4 row      1413.6    1190.4   59.9 ->  655   1353.7 -> 1949
#   queue count  861.6    1742.4  108.1 ->  979    753.5 -> 1625
set unit [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if { $unit eq "cvh_sf_store" } {
  # Max output: the pipeline's decode and correction of the P2 row, 1368 ps
  set_output_delay -max 1368 -clock clk -reference_pin $reference [get_ports {rd_data[*]}]
  # Max output: the pipeline's P0 admission from the queue counts, 1625 ps
  set_output_delay -max 1625 -clock clk -reference_pin $reference [get_ports {queue_count[*]}]
  # Max input: the pipeline's P4 computes the pushed row and its valid, 1949 ps
  set_input_delay -max 1949 -clock clk -reference_pin $reference [get_ports {wr_valid wr_data[*]}]
} elseif { $unit eq "cvh_sf" } {
  # Max input: the store's bank and bypass selection of the P2 row, 1236 ps
  set_input_delay -max 1236 -clock clk -reference_pin $reference [get_ports {row_rd_data[*]}]
  # Max input: the store's count of queued rows per bank, 979 ps
  set_input_delay -max 979 -clock clk -reference_pin $reference [get_ports {queue_count[*]}]
  # Max output: the store's write-queue data select and setup, 655 ps
  set_output_delay -max 655 -clock clk -reference_pin $reference [get_ports {row_wr_valid row_wr_data[*]}]
}

# ----------------------------------------------------------------------------
# Crossings between the memory sub-units without a register
# ----------------------------------------------------------------------------
# cvh_mem is laid out as cvh_mem_rd, cvh_mem_wr and cvh_mem_flt. Six paths
# join them with no register between. Each budget is the time the side used
# in its own netlist from the flow's synthesis (syn/pnr/crossing_mem.tcl)
# plus an equal share of the path's slack, so the sides of a crossing add up
# to the period. The update ports of cvh_mem_wr feed the table flops and the
# presence compare alike, so the presence check keeps the write side of the
# table update and splits the rest. See README "Layout".
#   crossing        used by each side, ps          budgets, ps
#   line check      rd  111.9  flt 417.9  rd 149.8    753  1060   791
#   table update    wr  160.4  flt 747.6             1008  1596
#   line presence   wr  104.4  flt 389.5  wr  66.5   1008   960   636
#   table full      flt 342.0  wr   55.2             1445  1159
#   table count     flt 103.1  wr  476.2             1115  1489
#   poison flag     flt 104.4  rd   90.6             1309  1295
if { $unit eq "cvh_mem_rd" } {
  # Max output: the table's line compare and the read side's capture, 1851 ps
  set_output_delay -max 1851 -clock clk -reference_pin $reference [get_ports {hold_la[*]}]
  # Max input: the read side's check register and the table's compare, 1813 ps
  set_input_delay -max 1813 -clock clk -reference_pin $reference [get_ports flt_look_hit]
  # Max input: the table's sticky poison flag, 1309 ps
  set_input_delay -max 1309 -clock clk -reference_pin $reference [get_ports poison_all]
} elseif { $unit eq "cvh_mem_wr" } {
  # Max output: the table's insert, remove and count, 1596 ps
  set_output_delay -max 1596 -clock clk -reference_pin $reference \
    [get_ports {flt_update_valid flt_update_fail flt_update_la[*]}]
  # Max input: the write side's B2 line and the table's compare, 1968 ps
  set_input_delay -max 1968 -clock clk -reference_pin $reference [get_ports flt_present]
  # Max input: the table's full flag, 1445 ps
  set_input_delay -max 1445 -clock clk -reference_pin $reference [get_ports flt_full]
  # Max input: the table's count of lines, 1115 ps
  set_input_delay -max 1115 -clock clk -reference_pin $reference [get_ports {flt_used[*]}]
} elseif { $unit eq "cvh_mem_flt" } {
  # Max input: the read side's check register, 753 ps
  set_input_delay -max 753 -clock clk -reference_pin $reference [get_ports {look_la[*]}]
  # Max output: the read side's capture of the hit, 791 ps
  set_output_delay -max 791 -clock clk -reference_pin $reference [get_ports look_hit]
  # Max input: the write side's B2 outcome and line, 1008 ps
  set_input_delay -max 1008 -clock clk -reference_pin $reference \
    [get_ports {update_valid update_fail update_la[*]}]
  # Max output: the write side's error class from the presence, 636 ps
  set_output_delay -max 636 -clock clk -reference_pin $reference [get_ports update_present]
  # Max output: the write side's error class from the full flag, 1159 ps
  set_output_delay -max 1159 -clock clk -reference_pin $reference [get_ports update_full]
  # Max output: the write side's B1 need for the line, 1489 ps
  set_output_delay -max 1489 -clock clk -reference_pin $reference [get_ports {used[*]}]
  # Max output: the read side's poison of the line buffer write, 1295 ps
  set_output_delay -max 1295 -clock clk -reference_pin $reference [get_ports poison_all]
}

# The minimum delays of these ports stay at 0 ps as above: both sides of each
# crossing may be as short as a wire in the fast corner.
