# the lanes, lane delays, handover and match bank, the root table, the epoch and the L4 checks
# reach only metadata, status, L4 results and deep reads, so their nets are cut free and
# opt_clean removes the logic behind them before the wide structs are split
# the drain flag is cut too, because it gates only a PASS_CTRL write, which the harness makes
# at most once, on the empty block before the first beat
select -assert-count 12 w:dut.lane_out*.out w:dut.pass_out*.out w:dut.delayed_report*.report w:dut.pass_report*.report w:dut.u_egress.l4 w:dut.prof_if.root w:dut.epoch_if.active w:dut.deep_if*.read w:dut.deep_if*.index w:dut.u_cfg.block_empty
cutpoint w:dut.lane_out*.out w:dut.pass_out*.out w:dut.delayed_report*.report w:dut.pass_report*.report w:dut.u_egress.l4 w:dut.prof_if.root w:dut.epoch_if.active w:dut.deep_if*.read w:dut.deep_if*.index w:dut.u_cfg.block_empty
opt_clean
