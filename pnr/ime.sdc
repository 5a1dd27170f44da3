# CLOCK
create_clock -name clk -period 2353 [get_ports i_clk]

# PORT TIMING
# Every port meets a flop of a neighbouring unit on the same clock tree, so the port delays are
# taken from the clock at one of this unit's own flops. After the clock tree is built they then
# carry its insertion delay, as the neighbour's flops would. Timed from the ideal clock, the port
# paths of the larger units missed hold by the insertion delay and needed more hold buffers than
# the repair may insert.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    set reference_pin [get_full_name $pin]
    break
  }
}

# The minimum input delay is the fastest clock-to-Q of an ASAP7 flop at the fast corner
# (about 34 ps). The minimum output delay of 0 takes the receiving flop with no logic ahead of it.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max 706 -clock clk -reference_pin [get_pins $reference_pin] $data_inputs
set_input_delay -min 30 -clock clk -reference_pin [get_pins $reference_pin] $data_inputs
set_output_delay -max 706 -clock clk -reference_pin [get_pins $reference_pin] [all_outputs]
set_output_delay -min 0 -clock clk -reference_pin [get_pins $reference_pin] [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
