[tasks]
fetch lemma
position_0 lemma
position_4 lemma
position_8 lemma
position_12 lemma
step_2 lemma
step_8 lemma
step_32 lemma bitwuzla
collect lemma
records lemma
carry carry
walk bitwuzla
feed lemma
timing
cover

[options]
lemma: mode bmc
lemma: depth 1
carry: mode bmc
carry: depth 2
walk: mode bmc
walk: depth 2
timing: mode bmc
timing: depth 8
cover: mode cover
cover: depth 8

[engines]
bitwuzla: smtbmc --nopresat bitwuzla
~bitwuzla: smtbmc --nopresat yices

[script]
fetch: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_FETCH -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
position_0: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_POSITION=0 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
position_4: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_POSITION=4 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
position_8: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_POSITION=8 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
position_12: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_POSITION=12 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
step_2: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_STEP_2 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
step_8: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_STEP_8 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
step_32: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_STEP_32 -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
collect: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_COLLECT -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
records: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_RECORDS -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
carry: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_CARRY -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
walk: read_slang -D RPE_CONFIG_SMALL -D RPE_LEMMA_WALK -f rtl/rpe.f rpe_tlv_lemmas.sv rpe_tlv_formal.sv --top rpe_tlv_formal
feed: read_slang -D RPE_CONFIG_SMALL -f rtl/rpe.f rpe_formal_pkg.sv rpe_tail_lemmas.sv rpe_tail_formal.sv --top rpe_tail_formal --blackboxed-module rpe_md_extract --blackboxed-module rpe_md_assemble --blackboxed-module rpe_tlv_merge --blackboxed-module rpe_status_build
timing: read_slang -D RPE_CONFIG_SMALL -D RPE_TLV_TIMING -f rtl/rpe.f rpe_tlv_formal.sv --top rpe_tlv_formal
cover: read_slang -D RPE_CONFIG_SMALL -D RPE_TLV_TIMING -f rtl/rpe.f rpe_tlv_formal.sv --top rpe_tlv_formal
carry: proc
carry: cutpoint w:u_tlv.bytes_c1 w:u_tlv.region_end_c1 w:u_tlv.header_bytes_c1 w:u_tlv.min_length_c1 w:u_tlv.limit_c1 w:u_tlv.source_end_c1 w:u_tlv.jump_c2 w:u_tlv.error_c2 w:u_tlv.records_c2 w:u_tlv.jump_c3 w:u_tlv.jump_c4
walk: proc
walk: cutpoint w:u_tlv.bytes_c1 w:u_tlv.region_end_c1 w:u_tlv.header_bytes_c1 w:u_tlv.min_length_c1 w:u_tlv.limit_c1 w:u_tlv.source_end_c1 w:u_tlv.jump_c2 w:u_tlv.error_c2 w:u_tlv.records_c2 w:u_tlv.reached_c3 w:u_tlv.jump_c3 w:u_tlv.reached_c4 w:u_tlv.jump_c4 w:u_tlv.reached_c5
~feed: prep -flatten -top rpe_tlv_formal
feed: prep -flatten -top rpe_tail_formal

[files]
rtl ../../../rtl
rpe_tlv_lemmas.sv
rpe_tlv_formal.sv
rpe_tail_lemmas.sv
rpe_tail_formal.sv
rpe_formal_pkg.sv ../bounds/rpe_formal_pkg.sv
