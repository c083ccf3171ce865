rtl/rpe_pkg.sv
rtl/rpe_validate.sv
dv/unit/validate/tb_validate.sv
