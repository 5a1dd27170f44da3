set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port]} {
  unset_path_exceptions -from $reset_port
}
