# Places the leaves of mxu_arr or mxu_res as a grid of rows, the first row at the top edge.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap [expr { round($::env(MXU_GRID_GAP) * $dbu) }]
set band [expr { round($::env(MXU_GRID_BAND) * $dbu) }]

# GRID STEPS
# A leaf's pins sit on its own M3 and M4 tracks, so each origin must be a whole number of
# those pitches from the die origin as well as on the site and row grid: 0.108 um across
# (sites of 0.054 um, M3 at 0.036 um) and 2.16 um up (rows of 0.27 um, M4 at 0.048 um).
set step_x [expr { round(0.108 * $dbu) }]
set step_y [expr { round(2.16 * $dbu) }]

# LEAF NAMES
# mxu_arr: g_row[r].g_col[c].u_pe, with grid row r. mxu_res: the lanes of pair p of half h,
# g_half[h]...g_lane_pair[p].g_lane_col[c].u_lane. Half 0 takes the rows from the top edge
# down and half 1 the rows from the bottom edge up, mirrored so that the drain bus pins of
# every lane face the die edge, with the band for the C tiles between the halves.
set cells [dict create]
set rows 0
set cols 0
set half_rows 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {^g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]\.u_pe$} $name -> row col] } {
    dict set cells $row,$col [list $inst R0]
  } elseif { [regexp {^g_half\\?\[(\d)\\?\]\..*g_lane_pair\\?\[(\d+)\\?\]\.g_lane_col\\?\[(\d+)\\?\]\.u_lane$} \
    $name -> half pair col] } {
    set half_rows [expr { max($half_rows, $pair + 1) }]
    dict set cells $half,$pair,$col [list $inst [expr { $half == 0 ? "R0" : "MX" }]]
  } else {
    error "grid: unexpected macro $name"
  }
  set cols [expr { max($cols, $col + 1) }]
}
if { $half_rows > 0 } {
  # Half 1 counts its pairs from the bottom edge up.
  set rows [expr { 2 * $half_rows }]
  foreach key [dict keys $cells] {
    lassign [split $key ,] half pair col
    set row [expr { $half == 0 ? $pair : $rows - 1 - $pair }]
    dict set cells $row,$col [dict get $cells $key]
    dict unset cells $key
  }
} else {
  set band 0
  foreach key [dict keys $cells] {
    set rows [expr { max($rows, [lindex [split $key ,] 0] + 1) }]
  }
}
if { [dict size $cells] != $rows * $cols } {
  error "grid: [dict size $cells] leaves for a $rows x $cols grid"
}

# PLACEMENT
# The grid starts half a channel in from the core edge, with its pitch rounded up to the
# steps. The band, when there is one, opens between the two middle rows.
proc round_up { value step } {
  return [expr { (($value + $step - 1) / $step) * $step }]
}
set master [[lindex [dict get $cells 0,0] 0] getMaster]
set pitch_x [round_up [expr { [$master getWidth] + $gap }] $step_x]
set pitch_y [round_up [expr { [$master getHeight] + $gap }] $step_y]
set band [round_up $band $step_y]
set origin_x [round_up [expr { [$core xMin] + $gap / 2 }] $step_x]
set origin_y [round_up [expr { [$core yMin] + $gap / 2 }] $step_y]
for { set row 0 } { $row < $rows } { incr row } {
  for { set col 0 } { $col < $cols } { incr col } {
    lassign [dict get $cells $row,$col] inst orient
    set y [expr { $origin_y + ($rows - 1 - $row) * $pitch_y }]
    if { $row < $rows / 2 } {
      incr y $band
    }
    $inst setOrient $orient
    $inst setLocation [expr { $origin_x + $col * $pitch_x }] $y
    $inst setPlacementStatus LOCKED
  }
}
puts "grid: $rows x $cols leaves at a pitch of [expr { double($pitch_x) / $dbu }] x\
  [expr { double($pitch_y) / $dbu }] um"
