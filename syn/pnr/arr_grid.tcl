# Places the cells of mxu_arr as a grid, row 0 at the top edge where the B operands enter.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap [expr { round($::env(MXU_ARR_GAP) * $dbu) }]

# GRID STEPS
# A leaf's pins sit on its own M3 and M4 tracks, so each origin must be a whole number of
# those pitches from the die origin as well as on the site and row grid: 0.108 um across
# (sites of 0.054 um, M3 at 0.036 um) and 2.16 um up (rows of 0.27 um, M4 at 0.048 um).
set step_x [expr { round(0.108 * $dbu) }]
set step_y [expr { round(2.16 * $dbu) }]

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
# The grid starts half a channel in from the core edge, with its pitch rounded up to the steps.
proc round_up { value step } {
  return [expr { (($value + $step - 1) / $step) * $step }]
}
set master [[dict get $cells 0,0] getMaster]
set pitch_x [round_up [expr { [$master getWidth] + $gap }] $step_x]
set pitch_y [round_up [expr { [$master getHeight] + $gap }] $step_y]
set origin_x [round_up [expr { [$core xMin] + $gap / 2 }] $step_x]
set origin_y [round_up [expr { [$core yMin] + $gap / 2 }] $step_y]
for { set row 0 } { $row < $rows } { incr row } {
  for { set col 0 } { $col < $cols } { incr col } {
    set inst [dict get $cells $row,$col]
    set x [expr { $origin_x + $col * $pitch_x }]
    set y [expr { $origin_y + ($rows - 1 - $row) * $pitch_y }]
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus LOCKED
  }
}
puts "arr_grid: $rows x $cols cells at a pitch of [expr { double($pitch_x) / $dbu }] x\
  [expr { double($pitch_y) / $dbu }] um"
