# The macro placer set the skid FIFO macros along the die edge with their pin
# sides facing across 4 um gaps, and their clock came about 180 ps after that
# of the registers in front of them. They are placed here instead as 16 pairs
# back to back in a 4 by 4 array at the centre, pins facing 20 um channels.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set core_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]

set macro_width 8.36
set macro_height 28.0
set halo 2.0
set channel 20.0
set columns 4
set rows 4

set pair_width [expr {2 * $macro_width + 2 * $halo}]
set pair_pitch [expr {$pair_width + $channel}]
set row_pitch [expr {$macro_height + 2 * $halo}]
set array_width [expr {$columns * $pair_width + ($columns - 1) * $channel}]
set array_height [expr {$rows * $row_pitch - 2 * $halo}]
set left [expr {$core_x - $array_width / 2.0}]
set bottom [expr {$core_y - $array_height / 2.0}]

# snap to the placement site and row
proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# release the placer's result for the skid FIFO columns, or place_macro sees them as overlaps,
# and find them by their index whatever the hierarchy above the RAM
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {[regexp {u_fifo.*g_column\\?\[([0-9]+)\\?\]|^u_ram\.g_column\\?\[([0-9]+)\\?\]} \
           [$inst getName] -> fifo_index ram_index]} {
      $inst setPlacementStatus UNPLACED
      lappend macros [list "$fifo_index$ram_index" [$inst getName]]
    }
  }
}
set macros [lsort -integer -index 0 $macros]
if {[llength $macros] != 32} {
  error "macro_place.tcl: found [llength $macros] skid FIFO macros, expected 32"
}

for {set index 0} {$index < 32} {incr index} {
  set pair [expr {$index / 2}]
  set column [expr {$pair % $columns}]
  set row [expr {$pair / $columns}]
  set x [expr {$left + $column * $pair_pitch}]
  set orientation R0
  if {$index % 2} {
    set x [expr {$x + $macro_width + 2 * $halo}]
    set orientation MY
  }
  set y [expr {$bottom + $row * $row_pitch}]
  # the database keeps the escaped bus index in the instance name
  set name [lindex [lindex $macros $index] 1]
  place_macro -macro_name $name \
    -location [list [snap $x 0.054] [snap $y 0.27]] -orientation $orientation
}
