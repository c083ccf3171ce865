rtl/rpe_pkg.sv
rtl/rpe_sha256_pkg.sv
rtl/rpe_beat_if.sv
rtl/rpe_deep_if.sv
rtl/rpe_epoch_if.sv
rtl/rpe_head_if.sv
rtl/rpe_lane_out_if.sv
rtl/rpe_match_if.sv
rtl/rpe_prof_if.sv
rtl/rpe_reg_if.sv
rtl/rpe_report_if.sv
rtl/rpe_tbl_if.sv
rtl/rpe_axil_slave.sv
rtl/rpe_cfg.sv
rtl/rpe_csum_check.sv
rtl/rpe_csum_compress.sv
rtl/rpe_csum_range.sv
rtl/rpe_csum_window.sv
rtl/rpe_deep_capture.sv
rtl/rpe_delay_line.sv
rtl/rpe_digest_image.sv
rtl/rpe_sha256_core.sv
rtl/rpe_sha256_pad.sv
rtl/rpe_digest.sv
rtl/rpe_egress.sv
rtl/rpe_epoch_ctrl.sv
rtl/rpe_flag_fields.sv
rtl/rpe_hdr_view.sv
rtl/rpe_head_capture.sv
rtl/rpe_ingress.sv
rtl/rpe_lane.sv
rtl/rpe_lane_delay.sv
rtl/rpe_lane_tail.sv
rtl/rpe_len_fn.sv
rtl/rpe_match_bank.sv
rtl/rpe_md_assemble.sv
rtl/rpe_md_extract.sv
rtl/rpe_md_merge.sv
rtl/rpe_node_checks.sv
rtl/rpe_node_ops.sv
rtl/rpe_csum_fields.sv
rtl/rpe_csum_capture.sv
rtl/rpe_out_buffer.sv
rtl/rpe_par_capture.sv
rtl/rpe_window_shift.sv
rtl/rpe_pass_handover.sv
rtl/rpe_pass_merge.sv
rtl/rpe_validate.sv
rtl/rpe_parse_stage.sv
rtl/rpe_ram_1r1w.sv
rtl/rpe_root_lookup.sv
rtl/rpe_rule_records.sv
rtl/rpe_rx_normalise.sv
rtl/rpe_seg_sum.sv
rtl/rpe_skid_fifo.sv
rtl/rpe_stats.sv
rtl/rpe_stats_counter.sv
rtl/rpe_status_build.sv
rtl/rpe_hash_check.sv
rtl/rpe_table_ctrl.sv
rtl/rpe_tlv_collect.sv
rtl/rpe_tlv_position.sv
rtl/rpe_tlv.sv
rtl/rpe_tlv_merge.sv
rtl/rpe_toeplitz.sv
rtl/rpe_xmatch.sv
rtl/rpe_top.sv
