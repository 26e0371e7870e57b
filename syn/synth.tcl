yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set cell_libs $::env(SYNTH_CELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set period $::env(SYNTH_PERIOD)
set adder_map $::env(SYNTH_ADDER_MAP)

set param_args {}
foreach param $::env(SYNTH_PARAMS) {
  lappend param_args -G $param
}

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}

# Small-drive and scan cells stay out, as in the layout flow.
set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# LIBRARIES
read_liberty -lib -overwrite {*}$cell_libs
foreach lib $macro_libs {
  read_liberty -lib -overwrite $lib
}

# DESIGN
# The macros come from their Liberty views, so their simulation models in the
# file list are blackboxed rather than elaborated.
read_slang -f rtl/ozp_pka.f --top $top --keep-hierarchy {*}$param_args \
  --blackboxed-module fakeram7_2048x39 \
  --blackboxed-module fakeregfile_128x64
hierarchy -check -top $top

# COARSE
synth -top $top -run :fine

# MEMORIES LEFT AS FLOPS
set memory_file [open $out/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set module [string range $path 0 [expr {[string first / $path] - 1}]]
  set memory [string range $path [expr {[string first / $path] + 1}] end]
  set width [rtlil::get_param -uint $module $memory WIDTH]
  set size [rtlil::get_param -uint $module $memory SIZE]
  puts $memory_file "$module $memory $size $width [expr {$size * $width}]"
}
close $memory_file

# FINE
# Carries are mapped to Kogge-Stone prefix trees as in the layout flow, because
# ABC leaves the default ripple chains in place.
synth -top $top -run fine:check -noabc -extra-map $adder_map
yosys rename -wire t:\$_*DFF*
opt -purge

# CELL MAPPING
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
# ABC times each module from flop output to flop input with no clock-to-Q or
# setup time, so its target leaves them out of the period. Given the whole
# period it slows paths that it thinks have slack, such as a 64-bit add behind
# a carry-save level, past the real budget.
set register_overhead 120
abc -D [expr {$period - $register_overhead}] {*}$lib_args {*}$dont_use_args -constr $out/abc.constr
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# REPORTS
tee -o $out/check.txt check -assert -mapped
set macro_args {}
foreach lib $macro_libs {
  lappend macro_args -liberty $lib
}
tee -o $out/stat.txt stat -top $top {*}$lib_args {*}$macro_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
