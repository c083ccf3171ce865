yosys -import

set unit $::env(SYNTH_UNIT)
set out $::env(SYNTH_OUT)
set seq_lib $::env(SYNTH_SEQ_LIB)
set cell_libs $::env(SYNTH_CELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set memory_max_bits 4096

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set liberty_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend liberty_args -liberty $lib
}

# cells and macros are black boxes from their liberty views
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}

set slang_args [list -D SYNTHESIS -D RPE_ASAP7_MACROS --ignore-assertions \
  --allow-toplevel-iface-ports --top $unit -f $::env(SYNTH_FILE_LIST)]
foreach module $::env(SYNTH_BLACKBOXES) {
  lappend slang_args --blackboxed-module $module
}
foreach define $::env(SYNTH_DEFINES) {
  lappend slang_args -D $define
}
read_slang {*}$slang_args
hierarchy -check -top $unit

# coarse synthesis, then refuse any memory the flow would refuse
# the resource sharing pass is skipped where its SAT queries run for over half an hour
set kogge_stone $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
set synth_args [list -top $unit -flatten -noabc -extra-map $kogge_stone]
if {[lsearch -exact $::env(SYNTH_NOSHARE) $unit] >= 0} {
  lappend synth_args -noshare
}
synth {*}$synth_args -run :fine

set memory_report [open $out/memories.txt w]
set oversize 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set split_at [string first "/" $path]
  set module [string range $path 0 [expr {$split_at - 1}]]
  set cell [string range $path [expr {$split_at + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set bits [expr {$width * $size}]
  puts $memory_report "$cell $size x $width = $bits bits"
  if {$bits > $memory_max_bits} {
    set oversize 1
  }
}
close $memory_report
if {$oversize} {
  error "memory over $memory_max_bits bits left to flip-flops, see $out/memories.txt"
}

synth {*}$synth_args -run fine:

# cell mapping
chformal -remove
delete t:\$print
opt -purge
dfflibmap -liberty $seq_lib {*}$dont_use
opt
yosys rename -wire -suffix _reg t:DFF*
setundef -zero

# ABC sizes and buffers against these, the flow's values for ASAP7 (a BUFx2
# driver and four buffer inputs of load)
set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -D $::env(SYNTH_PERIOD) -constr $out/abc.constr \
  -script [file dirname [info script]]/abc_map.script {*}$liberty_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/stat.txt stat {*}$liberty_args
check -assert -mapped

# empty modules for the black boxed units, so that the timers can link, and no
# parameters on their instances, which the timers' netlist reader refuses
set blackbox_file [open $out/blackboxes.v w]
close $blackbox_file
set boxes {}
foreach module $::env(SYNTH_BLACKBOXES) {
  lappend boxes =$module
}
if {$boxes ne ""} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    set cells [tee -q -s result.string dump t:$module]
    foreach name [lsort -unique [regexp -all -inline {parameter \\(\S+)} $cells]] {
      if {![string match parameter* $name]} {
        setparam -unset $name t:$module
      }
    }
  }
  select {*}$boxes
  write_verilog -noattr -blackboxes -selected $out/blackboxes.v
  select -clear
}
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
