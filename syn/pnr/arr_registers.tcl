# Moves each operand register of mxu_arr to the middle of its line after global placement.

# The placer would leave a register beside the entry that feeds it, because the line it
# drives spans the same cells wherever it sits. The middle splits the wire between the
# decode cycle and the step. Detailed placement then legalizes the cells.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set cells [dict create]
set rows 0
set cols 0
foreach inst [$block getInsts] {
  if { [regexp {^g_row\[(\d+)\]\.g_col\[(\d+)\]\.u_pe$} [$inst getName] -> row col] } {
    dict set cells $row,$col [$inst getBBox]
    set rows [expr { max($rows, $row + 1) }]
    set cols [expr { max($cols, $col + 1) }]
  }
}

# LINE MIDDLES
# A register of row r goes into the channel between the two middle cells of the row, and a
# register of column c into the channel between the two middle cells of the column.
proc channel_middle { first second axis } {
  if { $axis eq "x" } {
    return [expr { ([$first xMax] + [$second xMin]) / 2 }]
  }
  return [expr { ([$first yMin] + [$second yMax]) / 2 }]
}

set moved 0
foreach inst [$block getInsts] {
  if { ![regexp {^g_([ab])_reg\[(\d+)\]\.} [$inst getName] -> side line] } {
    continue
  }
  if { $side eq "a" } {
    set left [dict get $cells $line,[expr { $cols / 2 - 1 }]]
    set right [dict get $cells $line,[expr { $cols / 2 }]]
    set x [channel_middle $left $right x]
    set y [expr { ([$left yMin] + [$left yMax]) / 2 }]
  } else {
    set upper [dict get $cells [expr { $rows / 2 - 1 }],$line]
    set lower [dict get $cells [expr { $rows / 2 }],$line]
    set x [expr { ([$upper xMin] + [$upper xMax]) / 2 }]
    set y [channel_middle $upper $lower y]
  }
  $inst setLocation [expr { $x - [[$inst getMaster] getWidth] / 2 }] \
    [expr { $y - [[$inst getMaster] getHeight] / 2 }]
  incr moved
}
if { $moved == 0 } {
  error "arr_registers: no operand register cell found"
}
puts "arr_registers: $moved cells moved to the middle of their lines"
