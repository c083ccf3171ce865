rtl/rpe_pkg.sv
rtl/rpe_tbl_if.sv
rtl/rpe_prof_if.sv
rtl/rpe_epoch_if.sv
rtl/rpe_axil_slave.sv
rtl/rpe_table_ctrl.sv
rtl/rpe_epoch_ctrl.sv
rtl/rpe_cfg.sv
rtl/rpe_cfg_checker.sv
dv/unit/cfg/tb_cfg.sv
