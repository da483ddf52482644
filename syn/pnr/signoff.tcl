source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Read the extracted parasitics when the platform has RCX rules, else estimate from the routes.
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -global_routing
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/7_signoff.txt w]

# CELLS AND AREA
# Fillers and tap cells are left out of both figures.
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [string match CORE_SPACER $type] || [string match CORE_WELLTAP $type] || [string match ENDCAP* $type] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]

# SLACK PER CORNER
# The timer returns seconds, and the figures are printed in picoseconds.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $out [format "setup_%s %.1f" $corner [expr { 1e12 * [sta::worst_slack_scene $scene max] }]]
  puts $out [format "hold_%s %.1f" $corner [expr { 1e12 * [sta::worst_slack_scene $scene min] }]]
}

# UNROUTED NETS
# A signal net with two or more pins and no routed wire counts as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# PORT DELAYS
# Every data port must take an input or output delay from the block SDC, with both a minimum
# and a maximum. The written constraints give each port its own lines, and a line without
# -min or -max sets both.
set ports_file $::env(REPORTS_DIR)/7_port_delays.txt
check_setup -verbose -no_input_delay -no_output_delay > $ports_file
set undelayed_names {}
set ports [open $ports_file]
foreach line [split [read $ports] "\n"] {
  if { [string match "  *" $line] } {
    lappend undelayed_names [string trim $line]
  }
}
close $ports

set sdc_file $::env(REPORTS_DIR)/7_port_delays.sdc
write_sdc $sdc_file
set bounds [dict create]
set sdc [open $sdc_file]
foreach line [split [read $sdc] "\n"] {
  if { ![regexp {^set_(input|output)_delay .*\[get_ports \{([^\}]+)\}\]$} $line -> kind names] } {
    continue
  }
  set flags [regexp -all -inline -- {-min|-max} $line]
  if { $flags eq {} } {
    set flags {-min -max}
  }
  foreach name $names {
    foreach flag $flags {
      dict set bounds $name $flag 1
    }
  }
}
close $sdc
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  if { ![dict exists $bounds $name -min] || ![dict exists $bounds $name -max] } {
    lappend undelayed_names $name
  }
}
set undelayed [llength [lsort -unique $undelayed_names]]
if { $undelayed > 0 } {
  puts "signoff: ports without a minimum or maximum delay: [lrange [lsort -unique $undelayed_names] 0 9]"
}
puts $out "undelayed_ports $undelayed"
close $out

# PORT PATHS
# The worst input path and the worst output path, each showing the port clock latency.
set paths_file $::env(REPORTS_DIR)/7_port_paths.txt
report_checks -from [all_inputs -no_clocks] -format full_clock_expanded > $paths_file
report_checks -to [all_outputs] -format full_clock_expanded >> $paths_file

# WORST PATHS
# The worst setup and hold path of each corner, for reading a missed slack.
set worst_file $::env(REPORTS_DIR)/7_worst_paths.txt
set worst [open $worst_file w]
close $worst
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded >> $worst_file
  }
}
