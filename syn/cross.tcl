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

set signal_count 0
foreach unit $units {
  set groups [dict create]
  foreach pin [get_pins -filter "direction == output" $unit/*] {
    set loads [receivers $pin]
    if {$loads eq ""} { continue }
    lassign [driver_kind $pin] kind driver
    if {$kind eq "flop" || $kind eq "const"} { continue }
    set bus [regsub {\[[0-9]+\]$} [get_name $pin] ""]
    dict lappend groups "$bus $kind" $pin
    foreach load $loads { dict lappend sinks "$bus $kind" $load }
  }

  # The slack of a bus is the least slack on its first gates in the receiving units, which
  # only paths through the bus reach. A search from the start of the worst path into that
  # gate then finds the whole path, and it is fast because it begins at one startpoint.
  dict for {key pins} $groups {
    lassign $key bus kind
    set loads [lsort -unique [dict get $sinks $key]]
    set targets [lsort -unique [lmap load $loads { lindex [split [get_full_name $load] /] 0 }]]
    set worst ""
    set worst_slack 1e30
    foreach load $loads {
      foreach leaf [net_pins [[$load term] net]] {
        if {[$leaf is_load] && [get_property $leaf slack_max] < $worst_slack} {
          set worst $leaf
          set worst_slack [get_property $leaf slack_max]
        }
      }
    }
    if {$worst eq ""} {
      puts "SIGNAL $unit $bus [llength $pins] $kind [join $targets ,] - - - - -"
      continue
    }
    # A path from a flop starts at the flop's clock pin. The clock port and the pins of any
    # clock gate ahead of it are no startpoint, and a search from them finds no path.
    set prefix [lreverse [[sta::vertex_worst_slack_path [lindex [$worst vertices] 0] max] pins]]
    set first [lindex $prefix 0]
    foreach pin [lrange $prefix 1 end] {
      if {![sta::is_clock $pin]} { break }
      set first $pin
    }
    if {[$first is_top_level_port]} { set first [get_ports [get_full_name $first]] }
    set path_end [find_timing_paths -path_delay max -from $first -through $worst]
    if {$path_end eq ""} {
      error "no path from [get_full_name $first] through [get_full_name $worst] for $unit $bus"
    }
    set start [get_full_name [get_property $path_end startpoint]]
    set from -
    if {[lindex [split $start /] 0] ne $unit} { set from $start }
    puts "SIGNAL $unit $bus [llength $pins] $kind [join $targets ,] [format %.1f $worst_slack]\
      $start [get_full_name [get_property $path_end endpoint]] [path_stretches $path_end] $from"
    incr signal_count
  }
  unset -nocomplain sinks
}
puts "SIGNALS $signal_count"
