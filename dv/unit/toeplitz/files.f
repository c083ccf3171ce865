rtl/rpe_pkg.sv
rtl/rpe_toeplitz.sv
dv/unit/toeplitz/tb_toeplitz.sv
