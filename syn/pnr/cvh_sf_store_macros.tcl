# ============================================================================
# cvh_sf_store_macros.tcl
# Bank macro placement of cvh_sf_store
# ============================================================================
# Each fakeram7_64x256 has all its pins on one short edge. The four macros of
# one RAM column (the same 256 bits of every bank) form a block of two by two
# around one vertical channel: banks 0 and 1 stand at its left with their
# pins turned right, banks 2 and 3 at its right with their pins turned left.
# Every write-queue data bit of a column then runs across one channel instead
# of the height of a stack of four banks. The four column blocks fill the
# core two by two, and the gaps between them and the core edge carry the
# standard cells that are not in a channel and the wires to the ports.
#
# The grid is taken from the core area, so that a change of the utilization
# moves the blocks with it. Free width and height are shared out in the
# fractions below. Corners snap to the placement site in x and to the M4
# track pitch in y, so that the pins sit on tracks.

# ----------------------------------------------------------------------------
# Grid
# ----------------------------------------------------------------------------
set macro_w      33.250
set macro_h      46.800
set site_x       0.054
set track_y      0.048

# fractions of the free width: edge, block channel, middle gap
set edge_x_frac  0.07
set chan_x_frac  0.30
set mid_x_frac   0.26

# fractions of the free height: edge, gap inside a block, middle gap
set edge_y_frac  0.15
set pair_y_frac  0.10
set mid_y_frac   0.50

set block        [ord::get_db_block]
set dbu          [[ord::get_db_tech] getDbUnitsPerMicron]
set core         [$block getCoreArea]
set core_x0      [expr {double([$core xMin]) / $dbu}]
set core_y0      [expr {double([$core yMin]) / $dbu}]
set core_w       [expr {double([$core dx]) / $dbu}]
set core_h       [expr {double([$core dy]) / $dbu}]

set free_x       [expr {$core_w - 4.0 * $macro_w}]
set free_y       [expr {$core_h - 4.0 * $macro_h}]
if { $free_x <= 0.0 || $free_y <= 0.0 } {
  error "cvh_sf_store core of $core_w um by $core_h um is too small for 16 banks"
}

proc snap { value step } {
  return [expr {round($value / $step) * $step}]
}

set edge_x       [expr {$free_x * $edge_x_frac}]
set chan_x       [expr {$free_x * $chan_x_frac}]
set mid_x        [expr {$free_x * $mid_x_frac}]
set edge_y       [expr {$free_y * $edge_y_frac}]
set pair_y       [expr {$free_y * $pair_y_frac}]
set mid_y        [expr {$free_y * $mid_y_frac}]

# left edge of each block, and bottom edge of each block
set block_w      [expr {2.0 * $macro_w + $chan_x}]
set block_h      [expr {2.0 * $macro_h + $pair_y}]
set block_x      [list [expr {$core_x0 + $edge_x}] \
                       [expr {$core_x0 + $edge_x + $block_w + $mid_x}]]
set block_y      [list [expr {$core_y0 + $edge_y}] \
                       [expr {$core_y0 + $edge_y + $block_h + $mid_y}]]

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
# Column c sits in block column (c mod 2) and block row (c / 2)
for { set column 0 } { $column < 4 } { incr column } {
  set x0 [lindex $block_x [expr {$column % 2}]]
  set y0 [lindex $block_y [expr {$column / 2}]]
  for { set bank 0 } { $bank < 4 } { incr bank } {
    if { $bank < 2 } {
      set x      $x0
      set orient MY
    } else {
      set x      [expr {$x0 + $macro_w + $chan_x}]
      set orient R0
    }
    set y [expr {$y0 + ($bank % 2) * ($macro_h + $pair_y)}]
    set name "g_bank\\\[$bank\\\].u_bank.u_ram.g_bank\\\[0\\\].g_column\\\[$column\\\].g_64x256.u_macro"
    place_macro -macro_name $name \
      -location [list [snap $x $site_x] [snap $y $track_y]] \
      -orientation $orient
  }
}
