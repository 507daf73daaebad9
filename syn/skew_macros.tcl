# Macro placement of the skew buffer

# Every tile has its pins on one vertical edge and blocks M1 to M4. Packed
# several tiles deep, the pins of the inner tiles could leave only on M6 over
# their neighbours, and global routing ended in congestion (GRT-0116), most of
# it on M6 at the edges of the packed blocks. Each copy's tiles are therefore
# placed in one row along a core edge (copy 0 at the bottom, copy 1 at the
# top), pins to the left, so that every pin reaches the standard cells below
# or above on M3, M5 and M7. The tiles of one column sit side by side, because
# they share the write data and the read multiplexer.

# Keep a strip of rows between each row of tiles and its core edge. The
# legalizer moves a cell by at most 100 rows (27 um), and without the strip
# three wire buffers that the repair after global routing put over the top
# row of tiles found no site (DPL-0036).

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set halo [expr {round(2.0 * $dbu)}]
set gap [expr {2 * $halo}]
set track [expr {round(0.048 * $dbu)}]
set strip [expr {round(8.0 * $dbu)}]

# Sort the tiles by copy, column and bank
set tiles {}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp {g_copy\\?\[([0-9]+)\\?\].*g_bank\\?\[([0-9]+)\\?\]\.g_column\\?\[([0-9]+)\\?\]} \
      $name -> copy bank column] } {
    utl::error FLW 1 "skew_macros: no copy, bank and column in macro $name"
  }
  if { $copy > 1 } {
    utl::error FLW 1 "skew_macros: macro $name of a third copy"
  }
  lappend tiles [list $copy $column $bank $inst]
}
if { [llength $tiles] == 0 } {
  utl::error FLW 1 "skew_macros: no macros"
}

# Place each row from the left edge of the core, one gap before every tile
set placed {0 0}
foreach tile [lsort -integer -index 0 [lsort -integer -index 1 [lsort -integer -index 2 $tiles]]] {
  lassign $tile copy column bank inst
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set index [lindex $placed $copy]
  set x [expr {[$core xMin] + $gap + $index * ($width + $gap)}]
  if { $copy == 0 } {
    set y [expr {(([$core yMin] + $strip + $track - 1) / $track) * $track}]
  } else {
    set y [expr {(([$core yMax] - $strip - $height) / $track) * $track}]
  }
  if { $x + $width + $halo > [$core xMax] } {
    utl::error FLW 1 "skew_macros: row $copy does not fit in the core width"
  }
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  lset placed $copy [expr {$index + 1}]
}
puts "skew_macros: placed [lindex $placed 0] and [lindex $placed 1] tiles in two rows"
