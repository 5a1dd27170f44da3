# Reads the whole design and fails on latches, loops, undriven or multiply driven nets.
set files {}
set f [open rtl/ime.f]
foreach line [split [read $f] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
close $f
yosys read_slang --top ime_top {*}$files
yosys hierarchy -check -top ime_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -initdrv
puts "ELAB CLEAN"
