# Macro placement of the skew buffer

# Every tile has its pins on one vertical edge and blocks M1 to M4. Packed
# several tiles deep, the pins of the inner tiles could leave only on M6 over
# their neighbours, and global routing ended in congestion (GRT-0116), most of
# it on M6 at the edges of the packed blocks. The tiles are therefore placed
# in two rows along the bottom and top core edges, pins to the left, so that
# every pin reaches the standard cells beside its row on M3, M5 and M7. Each
# copy takes its own half of both rows (copy 0 on the left), ten tiles a row,
# to keep its read multiplexer and decoder close to every tile. With each copy
# in one row across the core, that read path had 6 ps of setup slack after
# clock tree synthesis. The tiles of one column sit side by side, because they
# share the write data and the read multiplexer.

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
set row_tiles [expr {([llength $tiles] + 3) / 4}]

# Place each copy's tiles from the left edge of its half, one gap before
# every tile, the first row at the bottom
set placed {0 0}
set half [expr {([$core xMax] - [$core xMin]) / 2}]
foreach tile [lsort -integer -index 0 [lsort -integer -index 1 [lsort -integer -index 2 $tiles]]] {
  lassign $tile copy column bank inst
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set index [lindex $placed $copy]
  set slot [expr {$index % $row_tiles}]
  set x [expr {[$core xMin] + $copy * $half + $gap + $slot * ($width + $gap)}]
  if { $index < $row_tiles } {
    set y [expr {(([$core yMin] + $strip + $track - 1) / $track) * $track}]
  } else {
    set y [expr {(([$core yMax] - $strip - $height) / $track) * $track}]
  }
  if { $x + $width + $halo > [$core xMin] + ($copy + 1) * $half } {
    utl::error FLW 1 "skew_macros: copy $copy does not fit in its half of the core"
  }
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  lset placed $copy [expr {$index + 1}]
}
puts "skew_macros: placed [lindex $placed 0] and [lindex $placed 1] tiles, $row_tiles a row"
