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
  if { [regexp {^g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]\.u_pe$} [$inst getName] -> row col] } {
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

# REGISTER CELLS
# Synthesis names each operand flop after its bit of a_opnd or b_opnd, so the line is the
# bit over the bits of a line. The clock gate of a line keeps its generate name.
set flops [dict create a {} b {}]
set line_cells [dict create a {} b {}]
foreach inst [$block getInsts] {
  set name [$inst getName]
  if { [regexp {^\\?([ab])_opnd\\?\[(\d+)\\?\]} $name -> side bit] } {
    dict lappend flops $side [list $inst $bit]
  } elseif { [regexp {^g_([ab])_reg\\?\[(\d+)\\?\]\.} $name -> side line] } {
    dict lappend line_cells $side [list $inst $line]
  }
}
set lines [dict create a $rows b $cols]
foreach side {a b} {
  set count [llength [dict get $flops $side]]
  if { $count == 0 || $count % [dict get $lines $side] != 0 } {
    error "arr_registers: $count $side operand flops for [dict get $lines $side] lines"
  }
  set width [expr { $count / [dict get $lines $side] }]
  foreach entry [dict get $flops $side] {
    lassign $entry inst bit
    dict lappend line_cells $side [list $inst [expr { $bit / $width }]]
  }
}

# SPREAD
# The cells of a line are spread along the channel beside the middle cell of the line, so
# that detailed placement only has to move each one a short way into a free site.
set moved 0
foreach side {a b} {
  set by_line [dict create]
  foreach entry [dict get $line_cells $side] {
    lassign $entry inst line
    dict lappend by_line $line $inst
  }
  dict for {line insts} $by_line {
    set count [llength $insts]
    if { $side eq "a" } {
      set left [dict get $cells $line,[expr { $cols / 2 - 1 }]]
      set right [dict get $cells $line,[expr { $cols / 2 }]]
      set x [channel_middle $left $right x]
      set low [$left yMin]
      set span [expr { [$left yMax] - [$left yMin] }]
    } else {
      set upper [dict get $cells [expr { $rows / 2 - 1 }],$line]
      set lower [dict get $cells [expr { $rows / 2 }],$line]
      set y [channel_middle $upper $lower y]
      set low [$upper xMin]
      set span [expr { [$upper xMax] - [$upper xMin] }]
    }
    set index 0
    foreach inst $insts {
      set offset [expr { $low + (2 * $index + 1) * $span / (2 * $count) }]
      if { $side eq "a" } {
        set y $offset
      } else {
        set x $offset
      }
      $inst setLocation [expr { $x - [[$inst getMaster] getWidth] / 2 }] \
        [expr { $y - [[$inst getMaster] getHeight] / 2 }]
      incr index
      incr moved
    }
  }
}
if { $moved == 0 } {
  error "arr_registers: no operand register cell found"
}
puts "arr_registers: $moved cells moved to the middle of their lines"
