rtl/rpe_pkg.sv
rtl/rpe_deep_if.sv
rtl/rpe_hdr_view.sv
rtl/rpe_csum_compress.sv
rtl/rpe_ram_1r1w.sv
rtl/rpe_window_shift.sv
rtl/rpe_pass_handover.sv
rtl/rpe_pass_handover_checker.sv
dv/unit/pass_handover/tb_pass_handover.sv
