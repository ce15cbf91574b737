# RAM tiles of cd_upk_buf in one row along the south edge and one along the north edge

set block [ord::get_db_block]
set core [$block getCoreArea]
set site_width 54
set m4_pitch 48
set edge_gap 2000

# Tiles by column, then row
set tiles {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_row\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} [$inst getName] -> row column]} {
    error "cd_upk_buf_macros.tcl: no row and column in [$inst getName]"
  }
  lappend tiles [list $column $row $inst]
}
set tiles [lsort -integer -index 1 $tiles]
set tiles [lsort -integer -index 0 $tiles]
set count [llength $tiles]
if {$count == 0} {
  error "cd_upk_buf_macros.tcl: no RAM tiles"
}

# Pitch along a row
# Every pin of a tile is on its west edge, so each tile keeps its gap on that
# side and the wires leave the gap towards the core. The clock pins are near
# the north end of that edge, so the north row is mirrored to bring them next
# to the core rows. Clock tree synthesis puts a leaf buffer at each clock pin,
# and at the far end of a tile it lies beyond the legalizer's reach of 27 um.
set per_row [expr {($count + 1) / 2}]
set master [[lindex $tiles 0 2] getMaster]
set tile_width [$master getWidth]
set tile_height [$master getHeight]
set core_width [expr {[$core xMax] - [$core xMin]}]
set pitch [expr {$core_width / $per_row / $site_width * $site_width}]
set gap [expr {$pitch - $tile_width}]
if {$gap < 3000} {
  error "cd_upk_buf_macros.tcl: a core of [expr {$core_width / 1000.0}] um leaves [expr {$gap / 1000.0}] um between tiles"
}

set south [expr {(([$core yMin] + $edge_gap + $m4_pitch - 1) / $m4_pitch) * $m4_pitch}]

# Mirrored, a 28 um tile puts its pins 8 nm off the phase of the south row, so
# the north row is moved by as much to keep its pins in the same place among
# the M4 tracks.
set mirror_offset 8
set north [expr {(([$core yMax] - $edge_gap - $tile_height - $mirror_offset) / $m4_pitch) * $m4_pitch + $mirror_offset}]
set dbu [$block getDbUnitsPerMicron]

set index 0
foreach tile $tiles {
  set inst [lindex $tile 2]
  set slot [expr {$index % $per_row}]
  if {$index < $per_row} {
    set y $south
    set orientation R0
  } else {
    set y $north
    set orientation MX
  }
  set x [expr {[$core xMin] + $slot * $pitch + $gap}]
  place_macro -macro_name [$inst getName] \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation $orientation
  incr index
}
puts "placed $count RAM tiles, $per_row a row, [expr {$gap / 1000.0}] um apart"
