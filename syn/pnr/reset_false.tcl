set_false_path -from [get_ports -quiet i_rst_n]
