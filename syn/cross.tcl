# Sourced by sta.tcl on the linked top. Prints one SIGNAL line for each unit output bus that
# reaches another unit and is not driven from a flop or a RAM macro. A buffer or an inverter
# between the flop and the port is not counted as logic.
foreach register [all_registers -cells] { set ::is_register([get_full_name $register]) 1 }

proc net_pins {net} {
  set pins {}
  if {$net eq "NULL"} { return $pins }
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} { lappend pins [$iterator next] }
  $iterator finish
  return $pins
}

# Input pins of other units on the net outside a unit output, also through top-level gates
proc receivers {pin} {
  set found {}
  set nets [list [$pin net]]
  while {$nets ne ""} {
    set nets [lassign $nets net]
    foreach load [net_pins $net] {
      if {[$load is_hierarchical]} {
        if {[get_property $load direction] eq "input"} { lappend found $load }
      } elseif {[$load is_load] && ![$load is_top_level_port]} {
        foreach gate_pin [get_pins -of_objects [$load instance]] {
          if {[$gate_pin is_driver]} { lappend nets [$gate_pin net] }
        }
      }
    }
  }
  return $found
}

# Driver of a unit output inside the unit (flop, logic, const, or the unit input it is wired
# to) and the leaf pin that drives the output
proc driver_kind {pin} {
  set net [[$pin term] net]
  while 1 {
    set driver ""
    foreach inner [net_pins $net] {
      if {[$inner is_driver]} { set driver $inner }
    }
    if {$driver eq ""} {
      set iterator [$net term_iterator]
      set port ""
      while {[$iterator has_next]} {
        set term_pin [[$iterator next] pin]
        if {[get_property $term_pin direction] eq "input"} {
          set port [regsub {\[[0-9]+\]$} [get_name $term_pin] ""]
        }
      }
      $iterator finish
      return [list wire:$port ""]
    }
    if {![info exists output_driver]} { set output_driver $driver }
    set inst [$driver instance]
    if {[info exists ::is_register([get_full_name $inst])]} { return [list flop $output_driver] }
    set cell [$inst liberty_cell]
    if {[string match TIE* [get_name $cell]]} { return [list const $output_driver] }
    if {![$cell is_buffer] && ![$cell is_inverter]} { return [list logic $output_driver] }
    foreach input [get_pins -of_objects $inst -filter "direction == input"] { set net [$input net] }
  }
}

# Unit, cells and delay of each stretch of a path, in order
proc path_stretches {path_end} {
  set stretches {}
  set unit ""
  set cells {}
  set previous 0.0
  set last 0.0
  foreach point [get_property $path_end points] {
    set parts [split [get_full_name [get_property $point pin]] /]
    set point_unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : "top"}]
    if {$point_unit ne $unit && $unit ne ""} {
      lappend stretches "$unit:[llength [lsort -unique $cells]]:[format %.0f [expr {$last - $previous}]]"
      set previous $last
      set cells {}
    }
    set unit $point_unit
    lappend cells [join [lrange $parts 0 end-1] /]
    set last [get_property $point arrival]
  }
  lappend stretches "$unit:[llength [lsort -unique $cells]]:[format %.0f [expr {$last - $previous}]]"
  return [join $stretches >]
}

foreach unit $units {
  set groups [dict create]
  foreach pin [get_pins -filter "direction == output" $unit/*] {
    set loads [receivers $pin]
    if {$loads eq ""} { continue }
    lassign [driver_kind $pin] kind driver
    if {$kind eq "flop" || $kind eq "const"} { continue }
    set bus [regsub {\[[0-9]+\]$} [get_name $pin] ""]
    dict lappend groups "$bus $kind" $driver
    foreach load $loads { dict lappend sinks "$bus $kind" $load }
  }
  # A hierarchical pin and the leaf load on the same wire make a single -through, so the
  # paths are taken through the leaf driver inside the unit and the receiving unit's pins.
  set unit_inputs [get_pins -filter "direction == input" $unit/*]
  dict for {key drivers} $groups {
    lassign $key bus kind
    set loads [lsort -unique [dict get $sinks $key]]
    set targets [lsort -unique [lmap load $loads { lindex [split [get_full_name $load] /] 0 }]]
    # Each search frees the path ends of the one before.
    if {[string match wire:* $kind]} {
      set path_end [find_timing_paths -path_delay max -through $loads]
    } else {
      set path_end [find_timing_paths -path_delay max -through $drivers -through $loads]
    }
    set line "SIGNAL $unit $bus [llength $drivers] $kind [join $targets ,]\
      [format %.1f [get_property $path_end slack]] [get_full_name [get_property $path_end startpoint]]\
      [get_full_name [get_property $path_end endpoint]] [path_stretches $path_end]"
    set from_input -
    if {![string match wire:* $kind]} {
      set through [find_timing_paths -path_delay max -through $unit_inputs -through $drivers \
        -through $loads]
      if {$through ne ""} { set from_input [get_full_name [get_property $through startpoint]] }
    }
    puts "$line $from_input"
  }
  unset -nocomplain sinks
}
