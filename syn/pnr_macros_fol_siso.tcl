# fol_siso macro placement

# Stack the alpha tiles in two columns at the core edges, pins facing the core
# Every tile has its 152 signal pins on one short edge. The macro placer put
# three tiles in a row with pins facing the back of the next tile across a
# 4 um channel with no cells in it.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr { double([$core xMin]) / $dbu }]
set core_right [expr { double([$core xMax]) / $dbu }]
set core_bottom [expr { double([$core yMin]) / $dbu }]
set core_top [expr { double([$core yMax]) / $dbu }]
set tile_width 6.08
set tile_height 16.8
set edge_gap 2.0

# Spread four tiles a column evenly over the core height
set pitch [expr { ($core_top - $core_bottom - 2 * $edge_gap - $tile_height) / 3 }]
set left_x [expr { $core_left + $edge_gap }]
set right_x [expr { $core_right - $edge_gap - $tile_width }]
foreach bank {0 1} x [list $right_x $left_x] orient {R0 MY} {
  set slot 0
  foreach row {0 1} {
    foreach col {0 1} {
      set tile "g_alpha\\\[$bank\\\].u_alpha_ram.g_macro.g_tile_row\\\[$row\\\].g_tile_col\\\[$col\\\].g_fakeregfile_32x46.u_macro"
      set y [expr { $core_bottom + $edge_gap + $slot * $pitch }]
      place_macro -macro_name $tile -location [list $x $y] -orientation $orient
      incr slot
    }
  }
}
