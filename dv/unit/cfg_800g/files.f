+define+RPE_CONFIG_800G
rtl/rpe_pkg.sv
rtl/rpe_sha256_pkg.sv
rtl/rpe_tbl_if.sv
rtl/rpe_prof_if.sv
rtl/rpe_epoch_if.sv
rtl/rpe_reg_if.sv
rtl/rpe_report_if.sv
rtl/rpe_axil_slave.sv
rtl/rpe_hash_check.sv
rtl/rpe_table_ctrl.sv
rtl/rpe_epoch_ctrl.sv
rtl/rpe_par_capture.sv
rtl/rpe_stats_counter.sv
rtl/rpe_stats.sv
rtl/rpe_digest_image.sv
rtl/rpe_sha256_core.sv
rtl/rpe_sha256_pad.sv
rtl/rpe_digest.sv
rtl/rpe_cfg.sv
rtl/rpe_cfg_checker.sv
rtl/rpe_digest_checker.sv
rtl/rpe_par_capture_checker.sv
rtl/rpe_stats_checker.sv
dv/unit/cfg/tb_cfg.sv
dv/unit/cfg_800g/tb_cfg_800g.sv
