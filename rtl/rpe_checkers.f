rtl/rpe_cfg_checker.sv
rtl/rpe_egress_checker.sv
rtl/rpe_delay_line_checker.sv
rtl/rpe_ingress_checker.sv
rtl/rpe_deep_capture_checker.sv
rtl/rpe_lane_checker.sv
rtl/rpe_csum_window_checker.sv
rtl/rpe_par_capture_checker.sv
rtl/rpe_parse_stage_checker.sv
rtl/rpe_tlv_checker.sv
rtl/rpe_toeplitz_checker.sv
rtl/rpe_stats_checker.sv
rtl/rpe_xmatch_checker.sv
rtl/rpe_digest_checker.sv
rtl/rpe_top_checker.sv
rtl/rpe_bounds_checker.sv
rtl/rpe_pass_handover_checker.sv
