set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)

# Warning 1212 flags timing groups on output pins of the ASAP7 libraries and is harmless.
suppress_msg 1212

# DESIGN
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_*.lib]] { read_liberty $lib }
foreach lib [lsort [glob $lib_dir/fake*.lib]] { read_liberty $lib }
set netlists $out/netlist.v
if {[info exists ::env(SYN_NETLISTS)]} { set netlists $::env(SYN_NETLISTS) }
foreach netlist $netlists { read_verilog $netlist }
link_design $module
read_sdc syn/ime.sdc

# CONSTRAINT CHECKS
check_setup -verbose -no_clock -unconstrained_endpoints -loops -generated_clocks

# UNITS
# A linked unit is a hierarchical instance with cells, and a leaf without a Liberty cell
# is a module that was never found.
set units {}
foreach inst [get_cells *] {
  set name [get_full_name $inst]
  if {![$inst is_leaf]} {
    lappend units $name
    puts "UNIT $name [get_property $inst ref_name] [llength [get_cells $name/*]]"
  } elseif {[$inst liberty_cell] eq "NULL"} {
    puts "UNLINKED $name [get_property $inst ref_name]"
  }
}

# CLOCK GATES AND REGISTERS
# An ICG's enable is a clock gating check against the cell's own setup, and its clock arc carries
# clk to the flops behind it. A latch cell other than an ICG is never expected.
if {$units eq ""} {
  set gates [get_cells -quiet -filter "ref_name =~ ICG*" *]
  set flops [all_registers -cells -edge_triggered]
  array set is_flop {}
  foreach flop $flops { set is_flop([get_full_name $flop]) 1 }
  set gated 0
  set timed 0
  set worst ""
  foreach gate $gates {
    set gclk [get_nets -of_objects [get_pins -of_objects $gate -filter "direction == output"]]
    foreach pin [get_pins -quiet -of_objects $gclk -filter "direction == input"] {
      if {[info exists is_flop([get_full_name [get_cells -of_objects $pin]])]} { incr gated }
    }
    set path [find_timing_paths -path_delay max -to [get_pins -of_objects $gate -filter "name == ENA"]]
    if {$path ne ""} {
      incr timed
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
  }
  set latches 0
  foreach cell [all_registers -cells -level_sensitive] {
    if {![string match ICG* [get_property $cell ref_name]]} { incr latches }
  }
  set clocked [llength [all_registers -cells -edge_triggered -clock clk]]
  if {$worst ne ""} { set worst [format %.1f $worst] } else { set worst - }
  puts "GATES [llength $gates] $timed $worst"
  puts "FLOPS [llength $flops] $gated $clocked"
  puts "LATCHES $latches"
}

# SUMMARY
# The pins of a path come from its end back to its start.
proc unit_chain {path} {
  set chain {}
  foreach pin [lreverse [$path pins]] {
    set parts [split [get_full_name $pin] /]
    if {[llength $parts] > 2 && [lindex $parts 0] ne [lindex $chain end]} {
      lappend chain [lindex $parts 0]
    }
  }
  if {$chain eq ""} { return - }
  return [join $chain >]
}

puts "WNS [format %.1f [worst_slack -max]]"
puts "TNS [format %.1f [total_negative_slack -max]]"
puts "FAILING [sta::endpoint_violation_count max]"
set ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set line "PATH [format %.1f [get_property $path_end slack]] $start $end"
  if {$units ne ""} { append line " [unit_chain [$path_end path]]" }
  puts $line
}

# Paths that leave a unit and end at a register. A unit output and the next unit's input on
# one wire count as a single -through, so the inputs are not named.
if {$units ne ""} {
  set unit_outputs {}
  foreach unit $units {
    lappend unit_outputs {*}[get_pins -filter "direction == output" $unit/*]
  }
  set ends [find_timing_paths -path_delay max -through $unit_outputs \
    -to [all_registers -data_pins] -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts "CROSS [format %.1f [get_property $path_end slack]] $start $end [unit_chain [$path_end path]]"
  }
  sta::redirect_file_begin $out/cross.rpt
  sta::report_path_ends [lrange $ends 0 2]
  sta::redirect_file_end
  source syn/cross.tcl
}

# DETAIL
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 > $out/paths.rpt
report_check_types -max_delay -violators > $out/violators.rpt
