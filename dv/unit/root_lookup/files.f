rtl/rpe_pkg.sv
rtl/rpe_root_lookup.sv
dv/unit/root_lookup/tb_root_lookup.sv
