# ============================================================================
# elab.ys
# Elaboration check of the top level and one slice
# ============================================================================

# read_slang is given --no-proc so that the processes are lowered once, by
# proc, and not a second time over the whole design

# ----------------------------------------------------------------------------
# Full design at release sizes
# ----------------------------------------------------------------------------
read_slang --no-proc -f rtl/cvh_top.f --top cvh_top
hierarchy -check -top cvh_top
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# ----------------------------------------------------------------------------
# One slice at the layout size
# ----------------------------------------------------------------------------
design -reset
read_slang --no-proc -f rtl/cvh_top.f --top cvh_slice -G SF_SETS=256
hierarchy -check -top cvh_slice
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
