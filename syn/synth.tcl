# ============================================================================
# synth.tcl
# Yosys mapping of one slice to ASAP7
# ============================================================================

yosys -import

set root     $::env(CVH_ROOT)
set out      $::env(CVH_OUT)
set sets     $::env(CVH_SF_SETS)
set period   $::env(CVH_PERIOD)
set top      cvh_slice
set glue     [expr {[info exists ::env(CVH_TOP_GLUE)] && $::env(CVH_TOP_GLUE)}]
if {$glue} {
  set top cvh_top
}
set std_libs $::env(CVH_STD_LIBS)
set seq_lib  $::env(CVH_SEQ_LIB)
set ram_libs $::env(CVH_RAM_LIBS)

# Same list as the platform's DONT_USE_CELLS
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

set lib_args {}
foreach lib [concat $std_libs $ram_libs] {
  lappend lib_args -liberty $lib
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
foreach lib [concat $std_libs $ram_libs] {
  read_liberty -lib $lib
}

cd $root
set params [list -G SF_SETS=$sets]
if {[info exists ::env(CVH_PARAMS)]} {
  foreach item $::env(CVH_PARAMS) {
    lappend params -G $item
  }
}
read_slang -j 2 --keep-hierarchy -D CVH_ASAP7 -f rtl/cvh_top.f --top $top {*}$params
hierarchy -check -top $top

# The top level without its slices. The front end names each slice instance
# its own module, so the eight black boxes are merged into one cvh_slice, to
# which the netlist of the slice synthesized alone is linked for timing.
if {$glue} {
  blackbox {cvh_slice$*}
  yosys rename {cvh_slice$cvh_top.g_slice[0].u_slice} cvh_slice
  for {set k 0} {$k < 8} {incr k} {
    chtype -map "cvh_slice\$cvh_top.g_slice\[$k\].u_slice" cvh_slice $top
    if {$k > 0} {
      yosys delete "=cvh_slice\$cvh_top.g_slice?$k?.u_slice"
    }
  }
  select -assert-count 8 $top/t:cvh_slice
}

# For the run by unit, each unit instantiated by the slice stays a module of
# its own and everything below a unit is flattened into it, as in the layout
# runs. cvh_mem is laid out as its three sub-units, so they stay modules too.
# Nothing is optimized across the unit boundaries, and syn/pnr/budgets.tcl
# takes the port budgets of the layout units from this netlist.
set by_unit [expr {[info exists ::env(CVH_BY_UNIT)] && $::env(CVH_BY_UNIT)}]
if {$by_unit} {
  setattr -mod -set keep_hierarchy 1 {*$cvh_slice.u_*}
  setattr -mod -unset keep_hierarchy {*$cvh_slice.u_*.*}
  setattr -mod -set keep_hierarchy 1 {*$cvh_slice.u_mem.u_flt} {*$cvh_slice.u_mem.u_rd} {*$cvh_slice.u_mem.u_wr}
}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------
# FSM extraction is off, because it enumerates the 64-entry victim
# reservation pick for tens of minutes, and every state machine here is
# already written with its own encoding. Adders use the flow's Kogge-Stone
# carry map so that the timing matches what the layout build will see. The
# generic ABC pass is skipped because the liberty mapping below replaces it.
synth -top $top -flatten -noabc -nofsm \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$mem_v2

# Name flops after the registers they hold
yosys rename -wire t:\$_*DFF*

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------
dfflibmap -liberty $seq_lib {*}$dont_use
opt -fast

set constr $out/abc.constr
set handle [open $constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle

set abc_libs {}
foreach lib $std_libs {
  lappend abc_libs -liberty $lib
}
abc -D $period -constr $constr {*}$abc_libs {*}$dont_use

setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
autoname

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
check -assert -mapped
if {$by_unit} {
  tee -o $out/stat_units.txt stat {*}$lib_args
  write_verilog -noattr -noexpr -nohex -nodec $out/${top}_units.v
  exit
}
tee -o $out/stat.txt stat {*}$lib_args
tee -o $out/stat_std.txt stat {*}$lib_args t:*_ASAP7_75t_R
tee -o $out/stat_macro.txt stat {*}$lib_args t:fake*
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
if {$glue} {
  select =cvh_slice
  write_verilog -selected -blackboxes -noattr $out/slices.v
  select -clear
}
