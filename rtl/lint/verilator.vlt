`verilator_config

// admit is read only by testbenches, as the window close observation point
lint_off -rule UNUSEDSIGNAL -file "*rtl/rpe_top.sv" -match "*'admit'"

// look_ahead leaves the head capture only for the bound ingress checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/rpe_ingress.sv" -match "*'look_ahead'"

// package constants are shared with testbenches and the register header
lint_off -rule UNUSEDPARAM -file "*rtl/rpe_pkg.sv"

// every register block decodes a single control bit from its write data
lint_off -rule UNUSEDSIGNAL -file "*rtl/rpe_reg_if.sv" -match "*'wr_data'*"

// the behavioural array has no reset, only the macro path's read flag takes it
lint_off -rule UNUSEDSIGNAL -file "*rtl/rpe_ram_1r1w.sv" -match "*'rst_n'*"
