set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)

# Warning 1212 flags timing groups on output pins of the ASAP7 libraries and is harmless.
suppress_msg 1212

# DESIGN
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_*.lib]] { read_liberty $lib }
foreach lib [lsort [glob $lib_dir/fake*.lib]] { read_liberty $lib }
read_verilog $out/netlist.v
link_design $module
read_sdc syn/ime.sdc

# CONSTRAINT CHECKS
check_setup -verbose -no_clock -unconstrained_endpoints -loops -generated_clocks

# SUMMARY
puts "WNS [format %.1f [worst_slack -max]]"
puts "TNS [format %.1f [total_negative_slack -max]]"
set ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts "PATH [format %.1f [get_property $path_end slack]] $start $end"
}

# DETAIL
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 > $out/paths.rpt
report_check_types -max_delay -violators > $out/violators.rpt
