+define+RPE_CONFIG_800G
+define+RPE_CONFIG_SMALL
rtl/rpe_pkg.sv
rtl/rpe_beat_if.sv
rtl/rpe_lane_out_if.sv
rtl/rpe_report_if.sv
rtl/rpe_ram_1r1w.sv
rtl/rpe_seg_sum.sv
rtl/rpe_delay_line.sv
rtl/rpe_out_buffer.sv
rtl/rpe_csum_check.sv
rtl/rpe_egress.sv
rtl/rpe_egress_checker.sv
dv/unit/csum_check/tb_csum_check.sv
dv/unit/csum_check_small_800g/tb_csum_check_small_800g.sv
