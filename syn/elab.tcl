set files {}
set f [open rtl/ime.f]
foreach line [split [read $f] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
close $f
set latches {t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u}

# DESIGN
# The clock gate wrapper is read as a black box here and checked on its own below, because its
# simulation model holds the enable in a latch and that latch is the only one allowed.
yosys read_slang --top ime_top --blackboxed-module ime_clock_gate {*}$files
yosys hierarchy -check -top ime_top
yosys proc
foreach latch [split [string trim [yosys tee -q -s result.string select -list {*}$latches]] "\n"] {
  lassign [split $latch /] module cell
  puts "latch $latch from [rtlil::get_attr -string $module $cell src]"
}
yosys select -assert-none {*}$latches
yosys flatten
yosys opt_clean
yosys check -assert -initdrv
set gates [llength [split [string trim [yosys tee -q -s result.string select -list t:ime_clock_gate]] "\n"]]

# CLOCK GATE MODEL
# Exactly one 1-bit latch, transparent while i_clk is low, so the gated clock cannot glitch.
yosys design -reset
yosys read_slang --top ime_clock_gate [lsearch -inline -glob $files */ime_clock_gate.sv]
yosys proc
yosys select -assert-count 1 {*}$latches
yosys select -assert-count 1 t:\$dlatch r:WIDTH=1 %i r:EN_POLARITY=0 %i
yosys select -assert-count 1 t:\$dlatch %x:+\[EN\] w:i_clk %i
puts "clock gates: $gates"
puts "ELAB CLEAN"
