[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc --nopresat yices

[script]
read_slang -f rtl/rpe.f rpe_tlv_formal.sv --top rpe_tlv_formal
prep -top rpe_tlv_formal

[files]
../../../rtl
rpe_tlv_formal.sv
