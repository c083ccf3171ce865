rtl/rpe_pkg.sv
rtl/rpe_pass_merge.sv
dv/unit/pass_merge/tb_pass_merge.sv
