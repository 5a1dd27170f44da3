set_false_path -from [get_ports i_rst_n]
