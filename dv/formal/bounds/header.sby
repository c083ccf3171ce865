[tasks]
view
length
checks

[options]
mode bmc
depth 1

[engines]
smtbmc --nopresat yices

[script]
view: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_VIEW -f rtl/rpe.f rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
length: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_LENGTH -f rtl/rpe.f rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -f rtl/rpe.f rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
prep -flatten -top rpe_header_formal

[files]
rtl ../../../rtl
rpe_header_lemmas.sv
rpe_header_formal.sv
