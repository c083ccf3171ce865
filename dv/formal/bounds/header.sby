[tasks]
view cycle
length cycle
flags cycle
sums cycle
checks_bound cycle
checks_handover cycle
checks_region cycle
checks_slot cycle
checks_slot_last cycle
checks_bound_last cycle
checks_handover_last cycle
checks_region_last cycle
carry_1 carry
carry_2 carry
carry_out carry
carry_out_last carry
entry cycle

[options]
cycle: mode bmc
cycle: depth 1
carry: mode bmc
carry: depth 2

[engines]
smtbmc --nopresat yices

[script]
view: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_VIEW -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
length: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_LENGTH -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
flags: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_FLAGS -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
sums: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_SUMS -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_bound: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_BOUND -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_handover: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_HANDOVER -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_region: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_REGION -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_slot: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_SLOT -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_slot_last: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_SLOT -D RPE_LAST_STAGE -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_bound_last: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_BOUND -D RPE_LAST_STAGE -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_handover_last: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_HANDOVER -D RPE_LAST_STAGE -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
checks_region_last: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CHECKS -D RPE_CHECKS_REGION -D RPE_LAST_STAGE -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_sum_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
carry_1: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CARRY -D RPE_CARRY_1 -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
carry_2: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CARRY -D RPE_CARRY_2 -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
carry_out: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CARRY -D RPE_CARRY_OUT -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
carry_out_last: read_slang -D RPE_CONFIG_SMALL -D RPE_PROVE_CARRY -D RPE_CARRY_OUT -D RPE_LAST_STAGE -f rtl/rpe.f rpe_formal_pkg.sv rpe_header_lemmas.sv rpe_header_formal.sv --top rpe_header_formal
entry: read_slang -D RPE_CONFIG_SMALL -f rtl/rpe.f rpe_formal_pkg.sv rpe_entry_lemmas.sv rpe_entry_formal.sv --top rpe_entry_formal --blackboxed-module rpe_parse_stage --blackboxed-module rpe_tlv --blackboxed-module rpe_lane_tail
checks_bound: proc
checks_bound: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_handover: proc
checks_handover: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_region: proc
checks_region: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_slot: proc
checks_slot: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_slot_last: proc
checks_slot_last: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_bound_last: proc
checks_bound_last: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_handover_last: proc
checks_handover_last: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
checks_region_last: proc
checks_region_last: cutpoint w:dut.u_node_checks.short_margin w:dut.u_node_checks.end_margin w:dut.u_node_checks.open_margin w:dut.u_node_checks.header_len w:dut.u_node_checks.node_end w:dut.u_node_checks.region_len
carry_1: proc
carry_1: cutpoint w:dut.view_c1 w:dut.mask_shift_c1
carry_2: proc
carry_2: cutpoint w:dut.partial_c2 w:dut.saturate_c2 w:dut.flag_total_c2 w:dut.base_add_c2 w:dut.start_c2 w:dut.end_bias_c2 w:dut.short_bias_c2 w:dut.region_bias_c2 w:dut.open_bias_c2 w:dut.min_fail_c2
carry_out: proc
carry_out: cutpoint w:dut.slot_c3
carry_out_last: proc
carry_out_last: cutpoint w:dut.slot_c3
~entry: prep -flatten -top rpe_header_formal
entry: prep -flatten -top rpe_entry_formal

[files]
rtl ../../../rtl
rpe_formal_pkg.sv
rpe_header_lemmas.sv
rpe_sum_lemmas.sv
rpe_header_formal.sv
rpe_entry_lemmas.sv
rpe_entry_formal.sv
