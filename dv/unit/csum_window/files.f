rtl/rpe_pkg.sv
rtl/rpe_csum_compress.sv
rtl/rpe_csum_range.sv
rtl/rpe_csum_window.sv
rtl/rpe_csum_window_checker.sv
dv/unit/csum_window/tb_csum_window.sv
