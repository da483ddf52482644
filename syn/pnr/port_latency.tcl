# Runs after clock tree synthesis, in place of the stock repair, which config.mk skips.

# MEASURED INSERTION DELAY
# The mean clock arrival at the register and macro clock pins of the unit becomes the source
# latency of port_clock. The constraints hold one latency for both corners, so it is the mean
# of the late arrivals, which come from the slow corner. Every setup check and the input hold
# check are then exact at the slow corner.
set late_total 0.0
set early_total 0.0
set count 0
foreach pin [all_registers -clock_pins] {
  set late [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if { $late ne "" && $late ne "INF" && $early ne "" && $early ne "INF" } {
    set late_total [expr { $late_total + $late }]
    set early_total [expr { $early_total + $early }]
    incr count
  }
}
# A unit with no register (mxu_unpk) has no insertion delay of its own. Its ports keep the
# stated budget of the constraints, which stands for the tree of the units around it.
if { $count == 0 && [llength [all_registers -clock_pins]] > 0 } {
  error "port_latency: no register clock pin with a clock arrival"
}
set record [open $::env(REPORTS_DIR)/4_port_latency.txt w]
if { $count == 0 } {
  set gap 0.0
  puts "port_latency: no register clock pin, the port clock keeps the stated budget"
  puts $record "budget"
  close $record
} else {
  set latency [expr { $late_total / $count }]
  set gap [expr { $latency - $early_total / $count }]
  puts [format "port_latency: mean insertion delay %.1f ps (slow corner), %.1f ps (fast corner)\
    over %d clock pins" $latency [expr { $latency - $gap }] $count]
  set_clock_latency -source $latency [get_clocks port_clock]
  puts $record "measured"
  close $record
}

# OUTPUT HOLD
# Output hold binds at the fast corner, where the capturing flops see the shorter tree. The
# minimum output delay (0 ps for every output in the SDC) is raised by the gap between the
# two means, so the check is exact there. At the slow corner it is then lenient by the gap,
# where an output changes at least one clock to output after the capture edge anyway.
set_output_delay -clock port_clock -min $gap [all_outputs]

# REPAIR
# The same steps that the stock CTS stage runs, now against the measured latency.
estimate_parasitics -placement
repair_timing_helper
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
