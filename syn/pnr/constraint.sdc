# 384 MHz, in picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Port delays are taken from the clock at one of this unit's own flip-flops,
# because every unit hangs on the same balanced clock tree and its neighbours'
# registers see the same insertion delay. From the ideal edge, every table
# write bit failed hold by the whole insertion delay (over 100 ps at BC).
set leaf {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set leaf $pin
    break
  }
}
set reference {}
if {$leaf ne {}} {
  set reference [list -reference_pin $leaf]
}

# Every port meets a register or a short path in the neighbouring unit, which
# keeps a quarter cycle on its side. For hold, a neighbour's register may change
# its output right at its clock edge, and a register here or there needs its
# data held just past the edge, so both minimum delays are 0.
set port_delay [expr {$clk_period / 4}]
set_input_delay -max $port_delay -clock clk {*}$reference $data_inputs
set_input_delay -min 0 -clock clk {*}$reference $data_inputs
set_output_delay -max $port_delay -clock clk {*}$reference $data_outputs
set_output_delay -min 0 -clock clk {*}$reference $data_outputs

# The match lookup crosses from a parse stage into rpe_xmatch and back within
# stage cycle 2, which is split as key 900 ps, compare 1000 ps and use 704 ps.
set key_time 900
set compare_time 1000
set lookup_in [get_ports -quiet {req*}]
set lookup_out [get_ports -quiet {rsp*}]
if {[llength $lookup_in] > 0} {
  set_input_delay -max $key_time -clock clk {*}$reference $lookup_in
  set_output_delay -max [expr {$clk_period - $key_time - $compare_time}] -clock clk {*}$reference $lookup_out
}
set match_out [get_ports -quiet {match_req*}]
set match_in [get_ports -quiet {match_rsp*}]
if {[llength $match_out] > 0} {
  set_output_delay -max [expr {$clk_period - $key_time}] -clock clk {*}$reference $match_out
  set_input_delay -max [expr {$key_time + $compare_time}] -clock clk {*}$reference $match_in
}
