# Places the lanes of mxu_att_pv on a 4 x 4 grid, each with its two O bank RAMs in a column beside it.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap [expr { round($::env(MXU_PV_GAP) * $dbu) }]
set ram_gap [expr { round($::env(MXU_PV_RAM_GAP) * $dbu) }]

# GRID STEPS
# As in grid.tcl, every origin sits on the site and row grid and a whole number of M3 and M4
# pitches from the die origin: 0.108 um across and 2.16 um up.
set step_x [expr { round(0.108 * $dbu) }]
set step_y [expr { round(2.16 * $dbu) }]

proc round_up { value step } {
  return [expr { (($value + $step - 1) / $step) * $step }]
}

# MACRO NAMES
# Lane i is g_lane[i].u_lane, and its RAM of bank b is g_bank[b].g_ram[i].u_ram...u_macro.
set lanes [dict create]
set rams [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {^g_lane\\?\[(\d+)\\?\]\.u_lane$} $name -> lane] } {
    dict set lanes $lane $inst
  } elseif { [regexp {^g_bank\\?\[(\d)\\?\]\.g_ram\\?\[(\d+)\\?\]\..*u_macro$} $name -> bank lane] } {
    dict set rams $lane,$bank $inst
  } else {
    error "pv_place: unexpected macro $name"
  }
}
if { [dict size $lanes] != 16 || [dict size $rams] != 32 } {
  error "pv_place: [dict size $lanes] lanes and [dict size $rams] RAMs, expected 16 and 32"
}

# RAM SIDE
# The RAM column goes on the side of the lane that holds most of its O pins (i_o_old from the
# RAMs, o_result to them), level with their mean height. The RAM pins are on its left edge, so
# a column left of the lane is mirrored to face it.
set lane_master [[dict get $lanes 0] getMaster]
set ram_master [[dict get $rams 0,0] getMaster]
set lane_w [$lane_master getWidth]
set lane_h [$lane_master getHeight]
set ram_w [$ram_master getWidth]
set ram_h [$ram_master getHeight]
set sum_x 0
set sum_y 0
set pins 0
foreach mterm [$lane_master getMTerms] {
  if { ![regexp {^(i_o_old|o_result)} [$mterm getName]] } {
    continue
  }
  set box [$mterm getBBox]
  incr sum_x [expr { ([$box xMin] + [$box xMax]) / 2 }]
  incr sum_y [expr { ([$box yMin] + [$box yMax]) / 2 }]
  incr pins
}
if { $pins == 0 } {
  error "pv_place: no O pins on $lane_master"
}
set ram_right [expr { $sum_x / $pins > $lane_w / 2 }]
set ram_pitch [round_up $ram_h $step_y]
set stack_h [expr { $ram_pitch + $ram_h }]
set stack_y [expr { $sum_y / $pins - $stack_h / 2 }]
set stack_y [expr { max(0, min($lane_h - $stack_h, $stack_y)) / $step_y * $step_y }]

# PLACEMENT
# Lane i takes row i / 4 from the top and column i mod 4, so the four lanes of one fill slot
# share a row and the four lanes of one byte of the V slice share a column. The grid is
# centred in the core with a channel on every side.
set pitch_x [round_up [expr { $lane_w + $ram_gap + $ram_w + $gap }] $step_x]
set pitch_y [round_up [expr { $lane_h + $gap }] $step_y]
set span_x [expr { 4 * $pitch_x - $gap }]
set span_y [expr { 4 * $pitch_y - $gap }]
set origin_x [round_up [expr { ([$core xMin] + [$core xMax] - $span_x) / 2 }] $step_x]
set origin_y [round_up [expr { ([$core yMin] + [$core yMax] - $span_y) / 2 }] $step_y]
for { set lane 0 } { $lane < 16 } { incr lane } {
  set x [expr { $origin_x + ($lane % 4) * $pitch_x }]
  set y [expr { $origin_y + (3 - $lane / 4) * $pitch_y }]
  if { $ram_right } {
    set lane_x $x
    set ram_x [round_up [expr { $x + $lane_w + $ram_gap }] $step_x]
    set ram_orient R0
  } else {
    set ram_x $x
    set lane_x [round_up [expr { $x + $ram_w + $ram_gap }] $step_x]
    set ram_orient MY
  }
  set inst [dict get $lanes $lane]
  $inst setOrient R0
  $inst setLocation $lane_x $y
  $inst setPlacementStatus LOCKED
  for { set bank 0 } { $bank < 2 } { incr bank } {
    set inst [dict get $rams $lane,$bank]
    $inst setOrient $ram_orient
    $inst setLocation $ram_x [expr { $y + $stack_y + (1 - $bank) * $ram_pitch }]
    $inst setPlacementStatus LOCKED
  }
}
puts "pv_place: 4 x 4 lanes at a pitch of [expr { double($pitch_x) / $dbu }] x\
  [expr { double($pitch_y) / $dbu }] um, RAMs on the [expr { $ram_right ? "right" : "left" }]"
