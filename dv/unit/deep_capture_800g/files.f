+define+RPE_CONFIG_800G
rtl/rpe_pkg.sv
rtl/rpe_beat_if.sv
rtl/rpe_deep_if.sv
rtl/rpe_head_if.sv
rtl/rpe_prof_if.sv
rtl/rpe_epoch_if.sv
rtl/rpe_ram_1r1w.sv
rtl/rpe_rx_normalise.sv
rtl/rpe_skid_fifo.sv
rtl/rpe_head_capture.sv
rtl/rpe_root_lookup.sv
rtl/rpe_deep_capture.sv
rtl/rpe_ingress.sv
rtl/rpe_ingress_checker.sv
rtl/rpe_deep_capture_checker.sv
dv/unit/deep_capture/tb_deep_capture.sv
dv/unit/deep_capture_800g/tb_deep_capture_800g.sv
