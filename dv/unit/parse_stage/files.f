rtl/rpe_pkg.sv
rtl/rpe_hdr_view.sv
rtl/rpe_len_fn.sv
rtl/rpe_flag_fields.sv
rtl/rpe_node_ops.sv
rtl/rpe_csum_fields.sv
rtl/rpe_csum_capture.sv
rtl/rpe_node_checks.sv
rtl/rpe_rule_records.sv
rtl/rpe_validate.sv
rtl/rpe_parse_stage.sv
rtl/rpe_parse_stage_checker.sv
