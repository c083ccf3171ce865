[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -D RPE_CONFIG_SMALL -f rtl/rpe.f rpe_bounds_formal.sv --top rpe_bounds_formal
prep -top rpe_bounds_formal

[files]
rtl ../../../rtl
rpe_bounds_formal.sv
