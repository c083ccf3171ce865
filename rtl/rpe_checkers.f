rtl/rpe_cfg_checker.sv
rtl/rpe_egress_checker.sv
rtl/rpe_ingress_checker.sv
rtl/rpe_lane_checker.sv
rtl/rpe_parse_stage_checker.sv
rtl/rpe_xmatch_checker.sv
rtl/rpe_top_checker.sv
rtl/rpe_bounds_checker.sv
