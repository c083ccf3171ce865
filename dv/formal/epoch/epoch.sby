[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D RPE_CONFIG_SMALL -f rtl/rpe.f rpe_epoch_formal.sv --top rpe_epoch_formal
prep -top rpe_epoch_formal

[files]
rtl ../../../rtl
rpe_epoch_formal.sv
