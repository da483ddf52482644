# Places the cells of mxu_arr as a grid, row 0 at the top edge where the B operands enter.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set gap [expr { round($::env(MXU_ARR_GAP) * $dbu) }]

# CELL NAMES
# Each cell is g_row[r].g_col[c].u_pe, and the grid takes its size from the names.
set cells [dict create]
set rows 0
set cols 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { ![regexp {^g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]\.u_pe$} [$inst getName] -> row col] } {
    error "arr_grid: unexpected macro [$inst getName]"
  }
  dict set cells $row,$col $inst
  set rows [expr { max($rows, $row + 1) }]
  set cols [expr { max($cols, $col + 1) }]
}
if { [dict size $cells] != $rows * $cols } {
  error "arr_grid: [dict size $cells] cells for a $rows x $cols grid"
}

# PLACEMENT
# Every origin sits on the site grid, half a channel in from the core edge.
set master [[dict get $cells 0,0] getMaster]
set pitch_x [expr { [$master getWidth] + $gap }]
set pitch_y [expr { [$master getHeight] + $gap }]
proc snap { value step } {
  return [expr { ($value / $step) * $step }]
}
for { set row 0 } { $row < $rows } { incr row } {
  for { set col 0 } { $col < $cols } { incr col } {
    set inst [dict get $cells $row,$col]
    set x [expr { [$core xMin] + [snap [expr { $gap / 2 + $col * $pitch_x }] $site_width] }]
    set y [expr { [$core yMin] + [snap [expr { $gap / 2 + ($rows - 1 - $row) * $pitch_y }] $row_height] }]
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus LOCKED
  }
}
puts "arr_grid: $rows x $cols cells at a pitch of [expr { double($pitch_x) / $dbu }] x\
  [expr { double($pitch_y) / $dbu }] um"
