# Tile positions of eul_spy, sourced by the flow before macro placement. The
# 42 row tiles stand in two rows of facing pairs, the left tile of a pair
# mirrored, so that the pins of both tiles open onto one channel between
# them. Every channel runs from the die edge to the band between the rows,
# where the control logic and the two status tiles are placed.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

set channel 28.0
set margin 12.0
set slots 11
set status_slot 5

# grid of the tile corners: rows of 0.27 um and M4 tracks of 0.048 um
# across, sites of 0.054 um and M3 and M5 tracks along
set grid_x [expr {round(0.432 * $dbu)}]
set grid_y [expr {round(2.16 * $dbu)}]

proc eul_spy_snap {value grid up} {
  if {$up} {
    return [expr {(($value + $grid - 1) / $grid) * $grid}]
  }
  return [expr {($value / $grid) * $grid}]
}

# tiles by column, from their generate index
set rows {}
set parts {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master ne "fakeregfile_128x64" && $master ne "fakeregfile_32x46"} {
    continue
  }
  if {![regexp {g_col\\?\[([0-9]+)\\?\]} [$inst getName] -> column]} {
    error "eul_spy floorplan: no column index in [$inst getName]"
  }
  if {$master eq "fakeregfile_128x64"} {
    lappend rows [list $column $inst]
  } else {
    lappend parts [list $column $inst]
  }
}
if {[llength $rows] != 42 || [llength $parts] != 2} {
  error "eul_spy floorplan: [llength $rows] row tiles and [llength $parts] status tiles, expected 42 and 2"
}
set rows [lsort -integer -index 0 $rows]
set parts [lsort -integer -index 0 $parts]

set row_master [[lindex $rows 0 1] getMaster]
set row_width [$row_master getWidth]
set row_height [$row_master getHeight]
set channel_dbu [expr {round($channel * $dbu)}]
set margin_dbu [expr {round($margin * $dbu)}]
set pair_width [expr {2 * $row_width + $channel_dbu}]
set pitch [expr {([$core dx] - 2 * $margin_dbu - $pair_width) / ($slots - 1)}]

set bottom_y [eul_spy_snap [expr {[$core yMin] + $margin_dbu}] $grid_y 1]
set top_y [eul_spy_snap [expr {[$core yMax] - $margin_dbu - $row_height}] $grid_y 0]
if {$top_y - $bottom_y - $row_height < $margin_dbu} {
  error "eul_spy floorplan: the die is too low for two rows of tiles"
}

# one facing pair, the left tile mirrored so that its pins face right
proc eul_spy_pair {left right slot y} {
  upvar core core margin_dbu margin_dbu pitch pitch channel_dbu channel_dbu
  upvar grid_x grid_x
  set width [[$left getMaster] getWidth]
  set left_x [expr {[$core xMin] + $margin_dbu + $slot * $pitch}]
  set right_x [expr {$left_x + $width + $channel_dbu}]
  $left setOrient MY
  $left setLocation [eul_spy_snap $left_x $grid_x 0] $y
  $left setPlacementStatus FIRM
  $right setOrient R0
  $right setLocation [eul_spy_snap $right_x $grid_x 0] $y
  $right setPlacementStatus FIRM
}

# columns 0 to 21 on top, 22 to 41 below on either side of the status tiles
for {set slot 0} {$slot < $slots} {incr slot} {
  set column [expr {2 * $slot}]
  eul_spy_pair [lindex $rows $column 1] [lindex $rows [expr {$column + 1}] 1] $slot $top_y
}
set column 22
for {set slot 0} {$slot < $slots} {incr slot} {
  if {$slot == $status_slot} {
    continue
  }
  eul_spy_pair [lindex $rows $column 1] [lindex $rows [expr {$column + 1}] 1] $slot $bottom_y
  incr column 2
}

# status tiles at the band, their tops level with the row tiles
set part_height [[[lindex $parts 0 1] getMaster] getHeight]
set part_y [eul_spy_snap [expr {$bottom_y + $row_height - $part_height}] $grid_y 0]
eul_spy_pair [lindex $parts 0 1] [lindex $parts 1 1] $status_slot $part_y
