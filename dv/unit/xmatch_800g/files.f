+define+RPE_CONFIG_800G
rtl/rpe_pkg.sv
rtl/rpe_xmatch.sv
rtl/rpe_xmatch_checker.sv
dv/unit/xmatch/tb_xmatch.sv
dv/unit/xmatch_800g/tb_xmatch_800g.sv
