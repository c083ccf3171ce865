[options]
mode bmc
depth 50

[engines]
abc bmc3

[script]
read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_PASS -D RPE_PROVE_LATENCY -D RPE_PROVE_ENTRY -f rtl/rpe.f rpe_frame_formal.sv --top rpe_frame_formal
hierarchy -top rpe_frame_formal
script cuts.ys

# the ingress is cut at the delay line entry, and its beats become free
select -assert-count 1 w:dut.beat_if.beat
cutpoint w:dut.beat_if.beat
opt_clean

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

# only the drain flag and the entry beat may stay free, and the beat's fields keep the names of
# the ingress wires that drove them
select -assert-none t:$anyseq %co:+[Y] t:$anyseq %d w:dut.u_cfg.block_empty %d w:dut.beat_if.beat %d w:dut.u_egress.u_line.framing_in %d w:dut.u_ingress.u_capture.p1_pop %d w:dut.u_ingress.g_deep*.u_deep.beat_sop %d w:dut.u_ingress.u_fifo.u_ram.rd_data %d

# the line keeps only the marker bits once its rows are registers
memory_map
splitcells
opt_clean

[files]
rtl ../../../rtl
rpe_frame_formal.sv
cuts.ys
