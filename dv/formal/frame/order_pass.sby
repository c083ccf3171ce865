[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_PASS -D RPE_PROVE_ORDER -f rtl/rpe.f rpe_frame_formal.sv --top rpe_frame_formal
hierarchy -top rpe_frame_formal
script cuts.ys
proc
opt_clean
splitcells
opt_clean
opt_dff
splitcells
opt_clean
memory_collect
opt_mem
opt_clean
prep -top rpe_frame_formal

# only the drain flag may stay free, and it gates nothing but a PASS_CTRL write,
# which the harness makes at most once, on the empty block before the first beat
select -assert-none t:$anyseq %co:+[Y] t:$anyseq %d w:dut.u_cfg.block_empty %d

[files]
rtl ../../../rtl
rpe_frame_formal.sv
cuts.ys
