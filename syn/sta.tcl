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
set internal_slack none
if {[llength $registers] > 0} {
  report_checks -path_delay max -from $registers -to [all_registers -data_pins] \
    -fields {fanout cap slew} -digits 1 > $out/internal.txt
  set internal [find_timing_paths -path_delay max -from $registers -to [all_registers -data_pins]]
  if {[llength $internal] > 0} {
    set internal_slack [format %.1f [get_property [lindex $internal 0] slack]]
  }
}

# paths named for the unit, each from one register group to another
set named_file [file dirname [info script]]/named_paths.tcl
set named_paths {}
if {[file exists $named_file]} {
  source $named_file
}
set named_report [open $out/named.txt w]
close $named_report
foreach {label unit from_pattern to_pattern} $named_paths {
  if {$unit ne $::env(SYNTH_UNIT)} {
    continue
  }
  set from_pins [get_pins -quiet $from_pattern]
  set to_pins [get_pins -quiet $to_pattern]
  if {[llength $from_pins] == 0 || [llength $to_pins] == 0} {
    error "named path $label: no pins match $from_pattern or $to_pattern"
  }
  set found [find_timing_paths -path_delay max -from $from_pins -to $to_pins]
  if {[llength $found] == 0} {
    error "named path $label: no timed path"
  }
  set named_report [open $out/named.txt a]
  puts $named_report [format "NAMED %s slack=%.1f start=%s end=%s" $label \
    [get_property [lindex $found 0] slack] \
    [get_full_name [get_property [lindex $found 0] startpoint]] \
    [get_full_name [get_property [lindex $found 0] endpoint]]]
  close $named_report
  report_checks -path_delay max -from $from_pins -to $to_pins \
    -fields {fanout cap slew} -digits 1 >> $out/named.txt
}

# worst setup path as one line, with the cells on its data path
set worst [find_timing_paths -path_delay max -group_path_count 1]
set depth 0
if {[llength $worst] == 0} {
  puts "RESULT unit=$::env(SYNTH_UNIT) slack=none start=none end=none depth=0 internal=$internal_slack"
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
  puts [format "RESULT unit=%s slack=%.1f start=%s end=%s depth=%d internal=%s" \
    $::env(SYNTH_UNIT) [get_property $path_end slack] $start $end $depth $internal_slack]
}
