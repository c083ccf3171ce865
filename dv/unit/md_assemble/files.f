rtl/rpe_pkg.sv
rtl/rpe_md_extract.sv
rtl/rpe_status_build.sv
rtl/rpe_md_assemble.sv
dv/unit/md_assemble/tb_md_assemble.sv
