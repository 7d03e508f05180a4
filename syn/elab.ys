# ============================================================================
# elab.ys
# Elaboration check of the top level and one slice
# ============================================================================

# ----------------------------------------------------------------------------
# Full design at release sizes
# ----------------------------------------------------------------------------
read_slang -f rtl/cvh_top.f --top cvh_top
hierarchy -check -top cvh_top
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# ----------------------------------------------------------------------------
# One slice at the layout size
# ----------------------------------------------------------------------------
design -reset
read_slang -f rtl/cvh_top.f --top cvh_slice -G SF_SETS=256
hierarchy -check -top cvh_slice
proc
flatten
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
