# Runs before global routing, for a unit whose settings file names it.

# The port clock keeps the mean insertion delay that syn/pnr/port_latency.tcl measured on
# placement parasitics, and the routed clock tree is faster, so an output loses hold after the
# repair of global routing, the last repair before detailed routing. The outputs that match
# MXU_HOLD_PORTS are repaired against a minimum output delay lower by MXU_HOLD_EXTRA, and
# port_hold_restore.tcl puts back the constraints' value before the stage writes them, so that
# every later stage and the signoff time the unchanged constraints.

# CURRENT VALUES
# The timer has no query for a port delay, so the values come from the constraints that this
# stage read, where port_latency.tcl set them.
set hold_ports {}
foreach port [get_ports $::env(MXU_HOLD_PORTS)] {
  if { [get_property $port direction] eq "output" } {
    dict set hold_ports [get_full_name $port] 1
  }
}
set ::port_hold_min [dict create]
set sdc [open $::env(RESULTS_DIR)/4_cts.sdc]
set pattern {^set_output_delay (\S+) -clock \[get_clocks \{port_clock\}\] -min -add_delay \[get_ports \{([^\}]+)\}\]$}
foreach line [split [read $sdc] "\n"] {
  if { [regexp $pattern $line -> delay port] && [dict exists $hold_ports $port] } {
    if { [dict exists $::port_hold_min $port] } {
      error "port_hold: two minimum output delays on $port"
    }
    dict set ::port_hold_min $port $delay
  }
}
close $sdc
if { [dict size $hold_ports] == 0 || [dict size $::port_hold_min] != [dict size $hold_ports] } {
  error "port_hold: [dict size $::port_hold_min] minimum output delays for\
    [dict size $hold_ports] outputs matching $::env(MXU_HOLD_PORTS)"
}

# STRICTER HOLD
dict for {port delay} $::port_hold_min {
  set_output_delay -clock port_clock -min [expr { $delay - $::env(MXU_HOLD_EXTRA) }] \
    [get_ports $port]
}
puts "port_hold: minimum output delay of [dict size $::port_hold_min] outputs lowered by\
  $::env(MXU_HOLD_EXTRA) ps for the repair"
