# Runs after clock tree synthesis, in place of the stock repair, which config.mk skips.

# MEASURED INSERTION DELAY
# The mean clock arrival at the register and macro clock pins of the unit, at the setup
# corner, becomes the source latency of port_clock.
set total 0.0
set count 0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if { $arrival ne "" && $arrival ne "INF" } {
    set total [expr { $total + $arrival }]
    incr count
  }
}
if { $count == 0 } {
  error "port_latency: no register clock pin with a clock arrival"
}
set latency [expr { $total / $count }]
puts [format "port_latency: mean insertion delay %.1f ps over %d clock pins" $latency $count]
set_clock_latency -source $latency [get_clocks port_clock]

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
