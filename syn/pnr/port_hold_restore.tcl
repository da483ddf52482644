# Runs after the repair of global routing, before the stage writes its constraints.
if { ![info exists ::port_hold_min] } {
  error "port_hold_restore: port_hold.tcl did not run in this stage"
}
dict for {port delay} $::port_hold_min {
  set_output_delay -clock port_clock -min $delay [get_ports $port]
}
puts "port_hold_restore: minimum output delay of [dict size $::port_hold_min] outputs restored"
