# CLOCK
set clock_port [get_ports -quiet i_clk]
if {[llength $clock_port]} {
  create_clock -name clk -period 2353 $clock_port
} else {
  create_clock -name clk -period 2353
}

set data_inputs [all_inputs]
if {[llength $clock_port]} {
  set data_inputs [delete_from_list $data_inputs $clock_port]
}

# PORT TIMING
if {[llength $clock_port]} {
  # Every port meets a flop of a neighbouring unit on the same clock tree, so the port delays
  # are taken from the clock at one of this unit's own flops. After the clock tree is built they
  # then carry its insertion delay, as the neighbour's flops would. Timed from the ideal clock,
  # the port paths of the larger units missed hold by the insertion delay and needed more hold
  # buffers than the repair may insert.
  set reference_pin ""
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match */CLK [get_full_name $pin]]} {
      set reference_pin [get_full_name $pin]
      break
    }
  }
  set reference {}
  if {$reference_pin ne ""} {
    set reference [list -reference_pin [get_pins $reference_pin]]
  }
  set input_max 706
  set output_max 706
} else {
  # A leaf without a clock (an AES round body or a GHASH multiply) sits between two flops of
  # its pipe, so its ports are timed against a virtual clock with the delays of the flop the
  # flow maps to (DFFHQx4_ASAP7_75t_R). The values are read from the SS Liberty of the RVT
  # sequential cells at 0.63 V and 100 C, with a 20 ps clock slew, a 5.76 fF load on Q and an
  # 80 ps slew on D. The clock-to-Q is 118.6 ps rising and 105.8 ps falling, and the setup is
  # 25.0 ps rising and 12.2 ps falling, so the larger of each pair is taken.
  set reference {}
  set input_max 119
  set output_max 25
}

# The minimum input delay is the fastest clock-to-Q of an ASAP7 flop at the fast corner
# (about 34 ps). The minimum output delay of 0 takes the receiving flop with no logic ahead of it.
set_input_delay -max $input_max -clock clk {*}$reference $data_inputs
set_input_delay -min 30 -clock clk {*}$reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min 0 -clock clk {*}$reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
