+define+RPE_CONFIG_800G
rtl/rpe_pkg.sv
rtl/rpe_reg_if.sv
rtl/rpe_report_if.sv
rtl/rpe_stats_counter.sv
rtl/rpe_stats.sv
rtl/rpe_par_capture.sv
rtl/rpe_stats_checker.sv
rtl/rpe_par_capture_checker.sv
dv/unit/stats/tb_stats.sv
dv/unit/stats_800g/tb_stats_800g.sv
