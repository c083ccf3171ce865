set out $::env(SYNTH_OUT)

foreach lib [concat $::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/blackboxes.v
read_verilog $out/netlist.v
link_design $::env(SYNTH_UNIT)
read_sdc [file dirname [info script]]/rpe.sdc

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $out/paths.txt
set registers [all_registers -clock_pins]
if {[llength $registers] > 0} {
  report_checks -path_delay max -from $registers -to [all_registers -data_pins] \
    -fields {fanout cap slew} -digits 1 > $out/internal.txt
}

# worst setup path as one line, with the cells on its data path
set worst [find_timing_paths -path_delay max -group_path_count 1]
set depth 0
if {[llength $worst] == 0} {
  puts "RESULT unit=$::env(SYNTH_UNIT) slack=none start=none end=none depth=0"
} else {
  set path_end [lindex $worst 0]
  set points [get_property $path_end points]
  foreach point [lrange $points 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts [format "RESULT unit=%s slack=%.1f start=%s end=%s depth=%d" $::env(SYNTH_UNIT) \
    [get_property $path_end slack] $start $end $depth]
}
