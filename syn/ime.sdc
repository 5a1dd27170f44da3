# CLOCK
create_clock -name clk -period 2353 [get_ports i_clk]

# PORT TIMING
set io_delay 706
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
