# Macro placement of the slot RAM tiles of cd_stm_tx and cd_stm_raw.
# Every pin of a tile is on its west edge in M4, so we stand the tiles in
# columns and turn each column's pin edge towards a channel of logic. Columns
# come in facing pairs, one mirrored (pins east) and one as drawn (pins west),
# with a channel between them, and the pairs stand back to back. The tiles of
# one RAM stay together in a column, because they share address and enables.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [$core xMin]
set core_ly [$core yMin]
set core_ux [$core xMax]
set core_uy [$core yMax]

# Placement grid
# A tile's pins sit on M4 tracks (pitch 48 nm from the die origin) when the
# tile is not flipped about x and its origin is a multiple of the pitch, so
# columns only mirror about y, and each tile takes its height rounded up to
# whole tracks (28 um of a 64x64 tile is not).
set track [expr {round(0.048 * $dbu)}]
set site [expr {round(0.054 * $dbu)}]
proc snap_up {value grid} {
  return [expr {(($value + $grid - 1) / $grid) * $grid}]
}
proc snap_down {value grid} {
  return [expr {($value / $grid) * $grid}]
}

# Tiles by kind, then by name
set tiles {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend tiles [list [$master getName] [$inst getName] [$master getWidth] \
      [snap_up [$master getHeight] $track]]
  }
}
if {[llength $tiles] == 0} {
  error "tile_columns.tcl: no macros in [$block getName]"
}
set tiles [lsort -index 1 -dictionary $tiles]
set tiles [lsort -index 0 $tiles]

# Columns
# A column takes tiles of one kind until the core height is used up.
set bottom [snap_up $core_ly $track]
set height [expr {$core_uy - $bottom}]
set columns {}
set column {}
set used 0
set kind {}
foreach tile $tiles {
  lassign $tile master name width tile_height
  if {$tile_height > $height} {
    error "tile_columns.tcl: a $master tile is taller than the core"
  }
  if {[llength $column] > 0 && ($master ne $kind || $used + $tile_height > $height)} {
    lappend columns $column
    set column {}
    set used 0
  }
  lappend column $tile
  set kind $master
  incr used $tile_height
}
lappend columns $column

# Channels
# Each pair of columns faces one channel. An odd last column faces a channel
# that runs to the east edge of the core. The outer columns stand one halo in
# from the core edge, because the block's ports on the west and east edges
# come in on M4, which the tiles block, and need room to climb over them.
set pairs [expr {([llength $columns] + 1) / 2}]
set tile_width 0
foreach column $columns {
  set width 0
  foreach tile $column {
    set width [expr {max($width, [lindex $tile 2])}]
  }
  lappend column_widths $width
  incr tile_width $width
}
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set inset [snap_up [expr {round($halo_x * $dbu)}] $site]
set channel [expr {$core_ux - $core_lx - 2 * $inset - $tile_width - $pairs * $site}]
set channel [snap_down [expr {$channel / $pairs}] $site]
set channel_min [expr {round((2 * $halo_x + 2) * $dbu)}]
if {$channel < $channel_min} {
  error [format "tile_columns.tcl: %d columns leave channels of %.2f um, less than %.2f um" \
    [llength $columns] [expr {double($channel) / $dbu}] [expr {double($channel_min) / $dbu}]]
}

# Place and lock
set x [expr {$core_lx + $inset}]
set index 0
foreach column $columns width $column_widths {
  set facing_east [expr {$index % 2 == 0}]
  set orient [expr {$facing_east ? "MY" : "R0"}]
  set column_height 0
  foreach tile $column {
    incr column_height [lindex $tile 3]
  }
  set y [expr {$bottom + [snap_down [expr {($height - $column_height) / 2}] $track]}]
  set left [snap_up $x $site]
  foreach tile $column {
    lassign $tile master name tile_width_one tile_height
    # Narrower tiles of a column keep their pin edge on the column's channel side
    set tile_x $left
    if {$facing_east} {
      set tile_x [expr {$left + $width - $tile_width_one}]
    }
    place_macro -macro_name $name -orientation $orient \
      -location [list [expr {double($tile_x) / $dbu}] [expr {double($y) / $dbu}]]
    incr y $tile_height
  }
  set x [expr {$left + $width}]
  if {$facing_east} {
    incr x $channel
  }
  if {$left + $width > $core_ux - $inset} {
    error "tile_columns.tcl: column $index ends outside the core"
  }
  incr index
}
puts [format "tile_columns.tcl: %d tiles in %d columns, channels of %.2f um" \
  [llength $tiles] [llength $columns] [expr {double($channel) / $dbu}]]
