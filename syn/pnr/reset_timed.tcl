set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  unset_path_exceptions -from $reset_port
}
