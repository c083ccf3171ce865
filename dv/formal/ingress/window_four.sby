[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RPE_CONFIG_800G -D RPE_CONFIG_SMALL -f rtl/rpe.f rpe_window_formal.sv --top rpe_window_formal --blackboxed-module rpe_ram_1r1w
hierarchy -top rpe_window_formal
cutpoint -blackbox
prep -flatten -top rpe_window_formal

[files]
rtl ../../../rtl
../bounds/rpe_window_formal.sv
