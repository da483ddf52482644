# A unit without a reset port (mxu_unpk) has nothing to leave out.
set reset_port [get_ports -quiet i_rst_n]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}
