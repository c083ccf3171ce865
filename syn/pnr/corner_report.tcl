# setup at the slow corner and hold at the fast one, after routing

if {[[ord::get_db] getChip] eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set worst [sta::worst_slack -$check -corner $corner]
    set total [sta::total_negative_slack -$check -corner $corner]
    puts $report [format "corner %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
  set power [lindex [sta::design_power [sta::find_scene $corner]] 3]
  puts $report [format "corner %s power %.6e" $corner $power]
}
close $report
