set module $::env(SYN_MODULE)
set out $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)
set period_ps 2353

# LIBRARIES
set cell_libs [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_*.lib]]
set dff_lib [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_*.lib]
set macro_libs [lsort [glob $lib_dir/fake*.lib]]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -lib $lib
}

# SOURCES
set files {}
set f [open rtl/ime.f]
foreach line [split [read $f] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
close $f
set params {}
foreach param $::env(SYN_PARAMS) { lappend params -G $param }

# UNITS AS BLACK BOXES
set units {}
if {[info exists ::env(SYN_STUBS)]} {
  yosys read_verilog -lib $::env(SYN_STUBS)
  set f [open syn/units.txt]
  foreach line [split [read $f] "\n"] {
    if {[llength $line] >= 2 && ![string match #* $line]} { lappend units $line }
  }
  close $f
  foreach unit $units { lappend params --blackboxed-module [lindex $unit 1] }
}
yosys read_slang -D IME_SYNTH_MACROS --top $module {*}$params {*}$files

# Each unit instance takes the name of its row in the unit list, so that the two intake
# instances link to their own netlists. Parameters are dropped because the stubs have none.
foreach unit $units {
  lassign $unit name unit_module
  foreach cell [split [yosys tee -q -s result.string select -list t:$unit_module] "\n"] {
    if {$cell eq ""} { continue }
    set cell [lindex [split $cell /] end]
    set match 1
    foreach param [lrange $unit 2 end] {
      lassign [split $param =] key value
      if {[rtlil::get_param -uint $module $cell $key] != $value} { set match 0 }
    }
    if {!$match} { continue }
    set dump [yosys tee -q -s result.string dump $module/$cell]
    foreach {- key} [regexp -all -inline {parameter \\(\S+)} $dump] {
      yosys setparam -unset $key $module/$cell
    }
    yosys chtype -set $name $module/$cell
  }
}
yosys hierarchy -check -top $module
yosys chformal -remove
set gates [llength [split [string trim [yosys tee -q -s result.string select -list t:ICG*]] "\n"]]

# GENERIC SYNTHESIS
yosys synth -top $module -flatten -noabc
yosys opt_clean -purge
yosys rename -wire {t:$_*DFF*}

# CELL MAPPING
yosys dfflibmap -liberty $dff_lib {*}$dont_use
yosys opt
yosys setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_libs {}
foreach lib $cell_libs { lappend abc_libs -liberty $lib }
# Stock script without &dch. On the large units &dch took most of the ABC run time, and on
# the CSR block leaving it out cost about 6% in delay.
set abc_script "+strash;&get,-n;&fraig,-x;&put;scorr;dc2;strash;&get,-n;&nf,-D,$period_ps;&put;"
append abc_script "buffer;upsize,-D,$period_ps;dnsize,-D,$period_ps;stime,-p"
yosys abc {*}$abc_libs {*}$dont_use -constr $out/abc.constr -script $abc_script
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# REPORTS
# An ICG whose flops were all removed is dropped as well, so every gate of the RTL must still be
# its cell here.
yosys select -assert-count $gates t:ICG*
yosys check -assert -mapped
set stat_libs {}
foreach lib [concat $cell_libs $macro_libs] { lappend stat_libs -liberty $lib }
yosys tee -q -o $out/stat.rpt stat {*}$stat_libs
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
