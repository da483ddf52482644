# Wire figures of mxu_arr after global or detailed routing: slack, congestion, and the broadcast,
# drain and gating-enable paths.
source $::env(SCRIPTS_DIR)/load.tcl

# STAGE
# By default the report reads the flow's global route, after clock tree synthesis. With
# ARR_REPORT_STAGE=final it reads the routed design with its extracted parasitics, as the
# signoff does. With ARR_REPORT_STAGE=place it global-routes the placed design itself with
# ideal clocks, for a run whose clock tree repair does not end in reasonable time, and with
# ARR_REPORT_STAGE=placement it times the placed design on placement parasitics, with no
# congestion figures.
set stage [expr { [info exists ::env(ARR_REPORT_STAGE)] ? $::env(ARR_REPORT_STAGE) : "grt" }]
if { $stage ni {grt final place placement} } {
  error "arr_report: unknown stage $stage"
}
if { $stage eq "final" } {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  set route_log $::env(LOG_DIR)/5_1_grt.log
} elseif { $stage eq "grt" } {
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]
  set route_log $::env(LOG_DIR)/5_1_grt.log
} else {
  load_design 3_place.odb 3_place.sdc
  set route_log ""
  if { $stage eq "place" } {
    source $::env(PLATFORM_DIR)/fastroute.tcl
    global_route -verbose
    set route_log $::env(LOG_DIR)/$::env(RUN_LOG_NAME_STEM).log
  }
}
set parasitics [dict get {final extracted grt global-route place global-route
  placement placement} $stage]
if { $stage eq "final" } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics [expr { $route_log eq "" ? "-placement" : "-global_routing" }]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/5_arr_report.txt w]
set paths_file $::env(REPORTS_DIR)/5_arr_paths.txt
close [open $paths_file w]

# SLACK
set die [$block getDieArea]
puts $out "stage $stage"
puts $out [format "die %.1f x %.1f um, %d cells, %d macros" \
  [expr { double([$die dx]) / $dbu }] [expr { double([$die dy]) / $dbu }] \
  [llength [$block getInsts]] [llength [find_macros]]]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $out [format "setup_%s %.1f ps, hold_%s %.1f ps" $corner \
    [expr { 1e12 * [sta::worst_slack_scene $scene max] }] $corner \
    [expr { 1e12 * [sta::worst_slack_scene $scene min] }]]
}
report_checks -path_delay max -scenes WC -format full_clock_expanded >> $paths_file

# CONGESTION
# The per-layer table of the global router, as its log gives it.
if { $route_log eq "" } {
  puts $out "congestion: no global route at this stage"
} else {
  set log [open $route_log]
  set lines [split [read $log] "\n"]
  close $log
  set first [lsearch -glob $lines "*Final congestion report*"]
  if { $first < 0 } {
    error "arr_report: no congestion report in the global routing log"
  }
  puts $out "congestion (global routing)"
  foreach line [lrange $lines $first+1 end] {
    if { [string match {\[*} $line] || ($line eq "" && [incr blank] > 1) } {
      break
    }
    puts $out "  $line"
  }
}

# PATHS
# Each group reports its worst WC setup path. Its wire delay runs from the first data pin
# (a port or a register output) to the end pin, and its rate is that delay over the
# Manhattan distance between them, so it includes repeaters, pin loads and detours.
proc pin_xy { pin } {
  set iterm [sta::sta_to_db_pin $pin]
  if { $iterm ne "NULL" } {
    lassign [$iterm getAvgXY] found x y
    return [list $x $y]
  }
  set bterm [[ord::get_db_block] findBTerm [get_full_name $pin]]
  set box [$bterm getBBox]
  return [list [expr { ([$box xMin] + [$box xMax]) / 2 }] [expr { ([$box yMin] + [$box yMax]) / 2 }]]
}

proc is_start { pin } {
  set iterm [sta::sta_to_db_pin $pin]
  if { $iterm eq "NULL" } {
    return [expr { [llength [get_ports -quiet [get_full_name $pin]]] > 0 }]
  }
  set master [[$iterm getInst] getMaster]
  return [expr { [$iterm getIoType] eq "OUTPUT" && ([$master isSequential] || [$master isBlock]) }]
}

# Pin properties come in the time unit of the libraries, ps.
proc pin_arrival { pin } {
  set rise [get_property $pin arrival_max_rise]
  set fall [get_property $pin arrival_max_fall]
  return [expr { max($rise, $fall) }]
}

proc report_group { out paths_file label ends_args } {
  global dbu
  set ends [find_timing_paths {*}$ends_args -path_delay max -scenes WC -group_path_count 1]
  if { [llength $ends] == 0 } {
    error "arr_report: no path for $label"
  }
  set end [lindex $ends 0]
  # A later property query can update the timer and free the path, so read it all first.
  set slack [expr { 1e12 * [$end slack] }]
  set arrival [expr { 1e12 * [$end data_arrival_time] }]
  # The path lists its pins from the end back through the launching clock tree. Its data
  # part starts at a port or at the output of a register or leaf.
  set pins {}
  set start ""
  foreach pin [[$end path] pins] {
    lappend pins $pin
    if { [llength $pins] > 1 && [is_start $pin] } {
      set start $pin
      break
    }
  }
  if { $start eq "" } {
    error "arr_report: no start pin on the path for $label"
  }
  set stop [lindex $pins 0]
  lassign [pin_xy $start] x0 y0
  lassign [pin_xy $stop] x1 y1
  set distance [expr { (abs($x1 - $x0) + abs($y1 - $y0)) / double($dbu) }]
  set delay [expr { $arrival - [pin_arrival $start] }]
  set rate [expr { $distance > 0 ? $delay / $distance : 0 }]

  puts $out [format "%s: slack %.1f ps, %s -> %s, %.1f um, wire %.1f ps, %.2f ns/mm" $label \
    $slack [get_full_name $start] [get_full_name $stop] $distance \
    $delay $rate]
  report_checks {*}$ends_args -path_delay max -scenes WC -format full_clock_expanded \
    >> $paths_file
}

set pe_b [get_pins -quiet g_row*u_pe/i_b*]
set pe_a [get_pins -quiet g_row*u_pe/i_a*]
# Synthesis names each operand flop after its bit of b_opnd or a_opnd.
set b_regs [get_cells -quiet b_opnd*]
set a_regs [get_cells -quiet a_opnd*]
puts $out "paths (WC, $parasitics parasitics)"
if { [llength $b_regs] == 0 || [llength $a_regs] == 0 } {
  error "arr_report: no operand register in the array"
}
report_group $out $paths_file "t+1 arr part, B" [list -from [get_ports i_b_opnd*] -to $b_regs]
report_group $out $paths_file "t+1 arr part, A" [list -from [get_ports i_a_opnd*] -to $a_regs]
report_group $out $paths_file "t+2 broadcast, B" [list -from $b_regs -to $pe_b]
report_group $out $paths_file "t+2 broadcast, A" [list -from $a_regs -to $pe_a]
report_group $out $paths_file "drain to the mxu_res port" [list -to [get_ports o_drain_bus*]]

# The CFG gating enable enters from the mxu_csr flop, is copied once per row, and each copy
# reaches the clock gate of every cell in its row through the cell's i_gate_en pin.
set gate_copies [get_cells -quiet g_row_ctl*gate_en_r*]
if { [llength $gate_copies] == 0 } {
  error "arr_report: no row copy of the gating enable"
}
report_group $out $paths_file "gating enable, port to row copy" \
  [list -from [get_ports i_gate_en] -to $gate_copies]
report_group $out $paths_file "gating enable, row copy to cell" \
  [list -from $gate_copies -to [get_pins -quiet g_row*u_pe/i_gate_en]]
close $out
