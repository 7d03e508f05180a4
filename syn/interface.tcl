# ============================================================================
# interface.tcl
# Interface logic of the mapped slice
# ============================================================================

yosys -import

set out      $::env(CVH_OUT)
set netlist  $::env(CVH_SLICE_NETLIST)
set stops    $::env(CVH_STOP_CELLS)

foreach lib [concat $::env(CVH_STD_LIBS) $::env(CVH_RAM_LIBS)] {
  read_liberty -lib $lib
}
read_verilog $netlist
hierarchy -check -top cvh_slice

# ----------------------------------------------------------------------------
# Cones
# ----------------------------------------------------------------------------
# Kept: the logic from the data inputs to the first flop or macro, the logic
# from the last flop or macro to the outputs, and those flops and macros. A
# path between the slice and the top level runs only through this logic, and
# every other cell on a net of the output side is kept as a load, so those
# paths time as in the whole slice. Paths inside the slice are timed by the
# slice run.
set rule {}
foreach cell $stops {
  lappend rule "-$cell"
}
set rule [join $rule ,]

select -set inputs i:* i:clk %d
select -set input_cone @inputs %co*:$rule
select -set input_side @input_cone @input_cone %co1
select -set output_cone o:* %ci*:$rule
select -set output_side @output_cone @output_cone %ci1 %ci1
select -set output_loads @output_side @output_side %co1
select -set keep @input_side @output_loads i:* o:*
select -set drop cvh_slice/* @keep %d

tee -o $out/interface_kept.txt stat @keep
delete @drop

# Unused outputs of the kept flops stay unconnected, so no clean-up pass runs
write_verilog -noattr -noexpr -nohex -nodec $out/cvh_slice_interface.v
