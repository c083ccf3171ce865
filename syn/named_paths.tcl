# label, unit, launching clock pins, capturing data pins
set named_paths {
  tlv_steps_1_2 rpe_tlv {jump_2*/CLK} {jump_3*/D reached_3*/D}
  tlv_steps_4_8 rpe_tlv {jump_3*/CLK reached_3*/CLK} {jump_4*/D reached_4*/D}
  tlv_steps_16_32 rpe_tlv {jump_4*/CLK reached_4*/CLK} {reached_5*/D}
  sha256_round rpe_cfg {u_digest.u_core.*/CLK} {u_digest.u_core.*/D}
  stats_packet_counters rpe_cfg {u_stats.*/CLK} {u_stats.u_pkt_*/D}
  stats_counters rpe_cfg {u_stats.*/CLK} {u_stats.g_*u_counter*/D}
  toeplitz_product rpe_toeplitz {field_*/CLK} {hash*/D}
}
