set out $::env(SYNTH_OUT)

foreach lib [concat $::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/blackboxes.v
read_verilog $out/netlist.v
link_design $::env(SYNTH_UNIT)
read_sdc [file dirname [info script]]/rpe.sdc

# cells on the data path of a timing path, counted by their output pins
proc path_depth {path_end} {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    if {[get_property [get_property $point pin] direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

proc path_line {path_end} {
  format "slack=%.1f start=%s end=%s depth=%d" [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] [path_depth $path_end]
}

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $out/paths.txt
set registers [all_registers -clock_pins]
set internal_line "internal=none"
if {[llength $registers] > 0} {
  report_checks -path_delay max -from $registers -to [all_registers -data_pins] \
    -fields {fanout cap slew} -digits 1 > $out/internal.txt
  set internal [find_timing_paths -path_delay max -from $registers -to [all_registers -data_pins]]
  if {[llength $internal] > 0} {
    set internal_end [lindex $internal 0]
    set internal_line [format "internal=%.1f internal_start=%s internal_end=%s internal_depth=%d" \
      [get_property $internal_end slack] [get_full_name [get_property $internal_end startpoint]] \
      [get_full_name [get_property $internal_end endpoint]] [path_depth $internal_end]]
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
  puts $named_report "NAMED $label [path_line [lindex $found 0]]"
  close $named_report
  report_checks -path_delay max -from $from_pins -to $to_pins \
    -fields {fanout cap slew} -digits 1 >> $out/named.txt
}

# worst setup path as one line
set worst [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $worst] == 0} {
  puts "RESULT unit=$::env(SYNTH_UNIT) slack=none start=none end=none depth=0 $internal_line"
} else {
  puts "RESULT unit=$::env(SYNTH_UNIT) [path_line [lindex $worst 0]] $internal_line"
}
