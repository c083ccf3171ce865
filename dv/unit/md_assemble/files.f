rtl/rpe_pkg.sv
rtl/rpe_status_build.sv
rtl/rpe_md_extract.sv
rtl/rpe_md_merge.sv
rtl/rpe_md_assemble.sv
rtl/rpe_tlv_merge.sv
rtl/rpe_pass_merge.sv
rtl/rpe_csum_compress.sv
rtl/rpe_csum_range.sv
rtl/rpe_csum_window.sv
rtl/rpe_toeplitz.sv
rtl/rpe_lane_tail.sv
dv/unit/md_assemble/tb_md_assemble.sv
