# 384 MHz, in picoseconds
set period 2604
create_clock -name clk -period $period [get_ports clk]

# ports meet registers in the neighbouring unit, which keeps a quarter cycle on its side
set port_delay [expr {$period / 4}]
set_input_delay $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay $port_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# The match lookup crosses from a parse stage into rpe_xmatch and back within
# stage cycle 2, so that cycle is split as key 900 ps, compare 1000 ps and use
# 704 ps. The action read by a registered index shares the same budget.
set key_time 900
set compare_time 1000
set match_out [get_ports -quiet {match_req*}]
set match_in [get_ports -quiet {match_rsp*}]
if {[llength $match_out] > 0} {
  set_output_delay [expr {$period - $key_time}] -clock clk $match_out
  set_input_delay [expr {$key_time + $compare_time}] -clock clk $match_in
}
set lookup_in [get_ports -quiet {req*}]
set lookup_out [get_ports -quiet {rsp*}]
if {[llength $lookup_in] > 0} {
  set_input_delay $key_time -clock clk $lookup_in
  set_output_delay [expr {$period - $key_time - $compare_time}] -clock clk $lookup_out
}

# Reset is not timed before placement, because its net is unbuffered until then.
set reset [get_ports -quiet rst_n]
if {[llength $reset] > 0} {
  set_false_path -from $reset
}
