# CLOCK
create_clock -name clk -period 2353 [get_ports i_clk]

# PORT TIMING
# The minimum input delay is the fastest clock-to-Q of an ASAP7 flop at the fast corner
# (about 34 ps), because every input comes from a flop in a neighbouring unit. The minimum
# output delay of 0 takes the receiving flop with no logic ahead of it.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 706 -clock clk $data_inputs
set_input_delay -min 30 -clock clk $data_inputs
set_output_delay -max 706 -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
