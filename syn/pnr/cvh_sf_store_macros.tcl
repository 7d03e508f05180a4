# ============================================================================
# cvh_sf_store_macros.tcl
# Bank macro placement of cvh_sf_store
# ============================================================================
# Each fakeram7_64x256 has all its pins on one short edge. The four macros of
# one RAM column (the same 256 bits of every bank) form a stack, and every
# stack turns its pin edge to a channel of standard cells, so no two pin
# edges face each other across a halo. Stacks 0 and 1 and stacks 2 and 3
# stand back to back, which leaves channels of 27 um at the left and right
# and of 56 um in the middle. Rows start on the M4 track grid, so that the
# pins sit on tracks.

# ----------------------------------------------------------------------------
# Grid
# ----------------------------------------------------------------------------
set stack_x      {29.052 66.312 155.520 192.780}
set stack_orient {R0     MY     R0      MY}
set row_y        {14.160 73.968 133.776 193.584}

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
for { set bank 0 } { $bank < 4 } { incr bank } {
  for { set column 0 } { $column < 4 } { incr column } {
    set name "g_bank\\\[$bank\\\].u_bank.u_ram.g_bank\\\[0\\\].g_column\\\[$column\\\].g_64x256.u_macro"
    place_macro -macro_name $name \
      -location [list [lindex $stack_x $column] [lindex $row_y $bank]] \
      -orientation [lindex $stack_orient $column]
  }
}
