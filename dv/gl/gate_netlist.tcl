# ============================================================================
# gate_netlist.tcl
# Slice netlist flattened onto its Liberty cell functions
# ============================================================================

yosys -import

set netlist  $::env(CVH_GL_NETLIST)
set out      $::env(CVH_GL_OUT)
set std_libs $::env(CVH_GL_STD_LIBS)
set ram_libs $::env(CVH_GL_RAM_LIBS)
set top      cvh_slice

# ----------------------------------------------------------------------------
# Cells
# ----------------------------------------------------------------------------
# Without -lib every standard cell becomes a module of gates and flops built
# from its Liberty function. The clock gates have no function there and are
# left out, so a netlist that used one would fail the hierarchy check. The
# macros stay black boxes for the models of the testbench.
foreach lib $ram_libs {
  read_liberty -lib $lib
}
foreach lib $std_libs {
  read_liberty -ignore_miss_func $lib
}
write_verilog -noattr $out/cells_liberty.v

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
read_verilog $netlist
hierarchy -check -top $top
tee -q -o $out/stat_mapped.txt stat $top

# Each cell instance is replaced by its function in place. opt_clean then
# removes the spare flop of the inverted state that every flop model
# carries, and the wires named after cell pins.
flatten -noscopeinfo
hierarchy -top $top
select -assert-none $top/t:*_ASAP7_75t_R
opt_clean -purge
check -assert
tee -q -o $out/stat_gates.txt stat $top
write_verilog -noattr $out/$top.v
