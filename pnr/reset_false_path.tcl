set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port]} {
  set_false_path -from $reset_port
}
