foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_db $::env(POWER_ODB)
read_sdc $::env(POWER_SDC)

# PARASITICS
if {$::env(POWER_SPEF) ne ""} {
  read_spef $::env(POWER_SPEF)
} else {
  source $::env(POWER_RC)
  estimate_parasitics -placement
}

# CLOCK GATES
# Each gate output is followed through the clock buffers down to the flop clock pins. Other
# loads are the dummy inverters that the clock tree adds for balance.
proc clock_sinks {pin} {
  set buffers 0
  set flops 0
  set other 0
  set queue [list $pin]
  while {[llength $queue]} {
    set driver [lindex $queue 0]
    set queue [lrange $queue 1 end]
    set net [get_nets -of_objects $driver]
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set cell [get_cells -of_objects $load]
      set master [get_property $cell ref_name]
      if {[string match BUF* $master]} {
        incr buffers
        lappend queue [get_pins -of_objects $cell -filter "direction == output"]
      } elseif {[string match DFF* $master] && [get_property $load lib_pin_name] eq "CLK"} {
        incr flops
      } else {
        incr other
      }
    }
  }
  return [list $buffers $flops $other]
}

foreach gate [get_cells -filter "ref_name =~ ICG*"] {
  set name [get_full_name $gate]
  lassign [clock_sinks [get_pins $name/GCLK]] buffers flops other
  set source [get_full_name [get_nets -of_objects [get_pins $name/CLK]]]
  puts "clock_gate $name [get_property $gate ref_name] $source $buffers $flops $other"
}

# ACTIVITY
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
report_activity_annotation
report_activity_annotation -report_unannotated > $::env(POWER_OUT).unannotated.rpt

# POWER
report_power -digits 4 > $::env(POWER_OUT).power.rpt
set report [open $::env(POWER_OUT).power.rpt]
set text [read $report]
close $report
puts $text
if {![regexp -line {^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)} $text -> internal switching leakage total]} {
  puts "no total in the power report"
  exit 1
}
puts "total_power $total"
