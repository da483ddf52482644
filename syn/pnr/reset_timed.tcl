unset_path_exceptions -from [get_ports -quiet i_rst_n]
