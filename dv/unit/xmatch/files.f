rtl/rpe_pkg.sv
rtl/rpe_xmatch.sv
rtl/rpe_xmatch_checker.sv
dv/unit/xmatch/tb_xmatch.sv
