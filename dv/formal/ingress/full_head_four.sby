[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RPE_CONFIG_800G -D RPE_CONFIG_SMALL -f rtl/rpe.f rpe_full_head_formal.sv --top rpe_full_head_formal --blackboxed-module rpe_ram_1r1w
hierarchy -top rpe_full_head_formal
cutpoint -blackbox
prep -flatten -top rpe_full_head_formal

[files]
rtl ../../../rtl
rpe_full_head_formal.sv
