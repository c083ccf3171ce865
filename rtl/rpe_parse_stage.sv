module rpe_parse_stage
  import rpe_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int PASS  = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        advance,
    input  logic                                        pass_enable,
    input  slot_t                                       slot_in,
    output slot_t                                       slot_out,
    output match_req_t                                  match_req,
    input  match_rsp_t                                  match_rsp,
    input  flag_store_t [FLAG_PROFILES-1:0]             flag_prof,
    input  tlv_store_t  [ TLV_PROFILES-1:0]             tlv_prof,
    input  logic        [HASH_PROFILES-1:0][EPOCHS-1:0] hash_member,
    input  logic        [HASH_PROFILES-1:0]             hash_good
);

  // fixed-offset fields reach up to 4 bytes from offset 63, so the view carries 3 bytes past the
  // nominal 64
  localparam int SPAN = VIEW_BYTES + 3;
  localparam int FIELD_W = 9;
  localparam int PRODUCT_W = FIELD_W + 4;
  localparam int FLAG_SUM_W = 8;
  localparam int SUM_W = PRODUCT_W + 2;

  // stage cycle 1
  logic        [        SPAN-1:0][7:0] view_c1;
  logic        [             4:0]      mask_shift_c1;
  flag_store_t                         flag_sel_c1;
  tlv_store_t                          tlv_sel_c1;
  logic                                flag_bad_c1;
  logic                                tlv_bad_c1;
  logic                                hash_bad_c1;
  logic                                prof_parity_c1;
  logic                                prof_config_c1;
  logic                                resume_reached_c1;
  logic        [PKT_CURSOR_W-1:0]      packet_cursor_c1;
  logic        [PKT_CURSOR_W-1:0]      packet_end_c1;

  slot_t                               slot_1;
  logic                                process_1;
  logic        [PKT_CURSOR_W-1:0]      packet_cursor_1;
  logic        [PKT_CURSOR_W-1:0]      packet_end_1;
  logic        [        SPAN-1:0][7:0] view_1;
  logic        [             4:0]      mask_shift_1;
  flag_prof_t                          flag_profile_1;
  logic                                prof_parity_1;
  logic                                prof_config_1;

  rpe_hdr_view #(
      .SPAN(SPAN)
  ) u_hdr_view (
      .window(slot_in.window),
      .cursor(slot_in.cursor),
      .view  (view_c1)
  );

  always_comb begin
    mask_shift_c1 = 5'd0;
    for (int i = 31; i >= 0; i--) begin
      if (slot_in.desc.len_mask[i]) begin
        mask_shift_c1 = 5'(i);
      end
    end
  end

  assign flag_sel_c1 = flag_prof[slot_in.desc.flag_prof];
  assign tlv_sel_c1 = tlv_prof[slot_in.desc.tlv_prof];
  assign flag_bad_c1 = ((^flag_sel_c1.entry) != flag_sel_c1.tag.parity) ||
      (flag_sel_c1.tag.member != flag_sel_c1.tag.member_check);
  assign tlv_bad_c1 = ((^tlv_sel_c1.entry) != tlv_sel_c1.tag.parity) ||
      (tlv_sel_c1.tag.member != tlv_sel_c1.tag.member_check);

  // the hash profile is too wide for a parity tree per stage, so its parity and membership
  // copies come checked from the configuration unit as one good bit per profile
  assign hash_bad_c1 = !hash_good[slot_in.desc.hash_prof];

  assign prof_parity_c1 = (slot_in.desc.flag_enable && flag_bad_c1) ||
      (slot_in.desc.tlv_enable && tlv_bad_c1) || (slot_in.desc.hash_enable && hash_bad_c1);
  assign prof_config_c1 = (slot_in.desc.flag_enable && !flag_sel_c1.tag.member[slot_in.epoch]) ||
      (slot_in.desc.tlv_enable && !tlv_sel_c1.tag.member[slot_in.epoch]) ||
      (slot_in.desc.hash_enable && !hash_member[slot_in.desc.hash_prof][slot_in.epoch]);

  // a second-pass slot is walked from its resume stage on
  assign resume_reached_c1 = (PASS == 0) || (STAGE_W'(STAGE) >= slot_in.resume_stage);

  // packet offset of the node, added here off the cycle 2 and 3 paths
  assign packet_cursor_c1 = PKT_CURSOR_W'(slot_in.base) + PKT_CURSOR_W'(slot_in.cursor);
  assign packet_end_c1 = PKT_CURSOR_W'(slot_in.base) + PKT_CURSOR_W'(slot_in.win_len);

  // parity report
  table_e                        prof_table_c1;
  logic        [TABLE_IDX_W-1:0] prof_index_c1;
  table_e                        prof_table_1;
  logic        [TABLE_IDX_W-1:0] prof_index_1;
  table_e                        prof_table_2;
  logic        [TABLE_IDX_W-1:0] prof_index_2;
  logic        [ENTRY_IDX_W-1:0] lookup_index_2;
  par_report_t                   par_c3;

  // failing profile, in the order flag, tlv, hash
  always_comb begin
    if (slot_in.desc.flag_enable && flag_bad_c1) begin
      prof_table_c1 = TBL_FLAG;
      prof_index_c1 = TABLE_IDX_W'(slot_in.desc.flag_prof);
    end else if (slot_in.desc.tlv_enable && tlv_bad_c1) begin
      prof_table_c1 = TBL_TLV;
      prof_index_c1 = TABLE_IDX_W'(slot_in.desc.tlv_prof);
    end else begin
      prof_table_c1 = TBL_HASH;
      prof_index_c1 = TABLE_IDX_W'(slot_in.desc.hash_prof);
    end
  end

  // reset clears only the valid bits and leaves the wide data unreset, and a slot without a
  // packet enters with its valid bits cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_1    <= slot_empty(slot_1);
      process_1 <= 1'b0;
    end else if (advance) begin
      slot_1    <= slot_in.valid ? slot_in : slot_empty(slot_in);
      process_1 <= slot_in.valid && slot_in.running && resume_reached_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      view_1          <= view_c1;
      mask_shift_1    <= mask_shift_c1;
      flag_profile_1  <= flag_sel_c1.entry;
      prof_parity_1   <= prof_parity_c1;
      prof_config_1   <= prof_config_c1;
      prof_table_1    <= prof_table_c1;
      prof_index_1    <= prof_index_c1;
      packet_cursor_1 <= packet_cursor_c1;
      packet_end_1    <= packet_end_c1;
    end
  end

  // stage cycle 2
  logic  [             3:0][ PRODUCT_W-1:0]                 partial_c2;
  logic                                                     saturate_c2;
  logic  [       RULES-1:0][           2:0]                 rule_flag_c2;
  logic  [             1:0][FLAG_SUM_W-1:0]                 flag_total_c2;
  logic  [       RULES-1:0][           1:0][FLAG_SUM_W-1:0] flag_offset_c2;
  logic  [       RULES-1:0]                                 rule_present_c2;
  logic  [       SUM_W-1:0]                                 base_add_c2;
  logic  [       SUM_W-1:0]                                 start_c2;
  logic  [       SUM_W-1:0]                                 end_bias_c2;
  logic  [       SUM_W-1:0]                                 short_bias_c2;
  logic  [       SUM_W-1:0]                                 region_bias_c2;
  logic  [       SUM_W-1:0]                                 open_bias_c2;
  logic  [             2:0]                                 key_bytes_c2;
  logic  [             3:0][           7:0]                 key_field_c2;
  logic  [       KEY_W-1:0]                                 key_c2;
  logic                                                     min_fail_c2;
  logic                                                     cond_fail_c2;
  logic  [             3:0]                                 cond_code_c2;
  logic  [    COUNTERS-1:0][ COUNTER_W-1:0]                 count_next_c2;
  logic                                                     count_fail_c2;
  logic  [     DEPTH_W-1:0]                                 depth_next_c2;
  logic                                                     encap_fail_c2;
  logic                                                     limit_reached_c2;
  logic  [    IP_END_W-1:0]                                 csum_end_c2;
  logic                                                     csum_fragmented_c2;
  logic                                                     csum_segments_c2;
  logic                                                     csum_udp_short_c2;
  logic                                                     csum_zero_c2;
  logic                                                     csum_ip_short_c2;
  logic                                                     csum_jumbo_c2;
  logic                                                     validation_fail_c2;
  logic  [      RULE_W-1:0]                                 validation_rule_c2;
  logic                                                     outer_check_c2;
  logic  [    IP_END_W-1:0]                                 own_ip_end_c2;

  slot_t                                                    slot_2;
  logic                                                     process_2;
  logic  [             3:0][ PRODUCT_W-1:0]                 partial_2;
  logic                                                     saturate_2;
  logic  [             1:0][FLAG_SUM_W-1:0]                 flag_total_2;
  logic  [       RULES-1:0][           1:0][FLAG_SUM_W-1:0] flag_offset_2;
  logic  [       RULES-1:0]                                 rule_present_2;
  logic  [       SUM_W-1:0]                                 base_add_2;
  logic  [       SUM_W-1:0]                                 start_2;
  logic  [       SUM_W-1:0]                                 end_bias_2;
  logic  [       SUM_W-1:0]                                 short_bias_2;
  logic  [       SUM_W-1:0]                                 region_bias_2;
  logic  [       SUM_W-1:0]                                 open_bias_2;
  logic  [             7:0]                                 region_offset_2;
  logic                                                     prof_parity_2;
  logic                                                     prof_config_2;
  logic                                                     min_fail_2;
  logic                                                     cond_fail_2;
  logic  [             3:0]                                 cond_code_2;
  logic  [    COUNTERS-1:0][ COUNTER_W-1:0]                 count_next_2;
  logic                                                     count_fail_2;
  logic  [     DEPTH_W-1:0]                                 depth_next_2;
  logic                                                     encap_fail_2;
  logic                                                     limit_reached_2;
  logic                                                     hit_2;
  logic  [ ENTRY_IDX_W-1:0]                                 index_2;
  logic                                                     lookup_parity_2;
  logic                                                     take_action_2;
  logic  [    IP_END_W-1:0]                                 csum_end_2;
  logic                                                     csum_fragmented_2;
  logic                                                     csum_segments_2;
  logic                                                     csum_udp_short_2;
  logic                                                     csum_zero_2;
  logic                                                     csum_ip_short_2;
  logic                                                     csum_jumbo_2;
  logic  [PKT_CURSOR_W-1:0]                                 packet_cursor_2;
  logic                                                     validation_fail_2;
  logic  [      RULE_W-1:0]                                 validation_rule_2;
  logic                                                     outer_check_2;
  logic  [    IP_END_W-1:0]                                 own_ip_end_2;

  rpe_len_fn #(
      .SPAN     (SPAN),
      .FIELD_W  (FIELD_W),
      .PRODUCT_W(PRODUCT_W)
  ) u_len_fn (
      .view      (view_1),
      .len_off   (slot_1.desc.len_off),
      .len_bytes (slot_1.desc.len_bytes),
      .len_mask  (slot_1.desc.len_mask),
      .mask_shift(mask_shift_1),
      .len_swap  (slot_1.desc.len_swap),
      .enable    (slot_1.desc.len_enable),
      .len_mult  (slot_1.desc.len_mult),
      .partial   (partial_c2),
      .saturate  (saturate_c2)
  );

  always_comb begin
    for (int r = 0; r < RULES; r++) begin
      rule_flag_c2[r] = slot_1.desc.rule[r].arg[2:0];
    end
  end

  rpe_flag_fields #(
      .SPAN (SPAN),
      .SUM_W(FLAG_SUM_W)
  ) u_flag_fields (
      .view        (view_1),
      .enable      (slot_1.desc.flag_enable),
      .profile     (flag_profile_1),
      .rule_flag   (rule_flag_c2),
      .rule_present(rule_present_c2),
      .total       (flag_total_c2),
      .offset      (flag_offset_c2)
  );

  // terms without header bytes are folded here, to leave one operand per length sum for the adds
  // of cycle 3
  assign base_add_c2 = SUM_W'(slot_1.desc.len_enable ? slot_1.desc.len_add : slot_1.desc.min_len);
  assign start_c2 = SUM_W'(slot_1.cursor) + base_add_c2;
  assign end_bias_c2 = start_c2 + ~SUM_W'(slot_1.win_len);
  assign short_bias_c2 = SUM_W'(slot_1.desc.len_add) - SUM_W'(slot_1.desc.min_len);
  assign region_bias_c2 = base_add_c2 - SUM_W'(slot_1.desc.tlv_off);
  assign open_bias_c2 = base_add_c2 + ~SUM_W'(slot_1.desc.tlv_off);

  rpe_node_ops #(
      .SPAN (SPAN),
      .STAGE(STAGE)
  ) u_node_ops (
      .view         (view_1),
      .min_len      (slot_1.desc.min_len),
      .cond         (slot_1.desc.cond),
      .count_op     (slot_1.desc.count_op),
      .count_idx    (slot_1.desc.count_idx),
      .encap        (slot_1.desc.encap),
      .cursor       (slot_1.cursor),
      .win_len      (slot_1.win_len),
      .depth        (slot_1.depth),
      .encap_limit  (slot_1.encap_limit),
      .hdr_count    (slot_1.hdr_count),
      .header_limit (slot_1.header_limit),
      .count        (slot_1.count),
      .count_limit  (slot_1.count_limit),
      .min_fail     (min_fail_c2),
      .cond_fail    (cond_fail_c2),
      .cond_code    (cond_code_c2),
      .count_next   (count_next_c2),
      .count_fail   (count_fail_c2),
      .depth_next   (depth_next_c2),
      .encap_fail   (encap_fail_c2),
      .limit_reached(limit_reached_c2)
  );

  // checksum fields at fixed offsets, and the ip end add, off the length function path
  rpe_csum_fields u_csum_fields (
      .head         (view_1[7:2]),
      .kind         (slot_1.desc.csum_kind),
      .cursor       (packet_cursor_1),
      .min_len      (slot_1.desc.min_len),
      .ip_valid     (slot_1.csum.ip.valid),
      .ip_end       (slot_1.csum.ip.ip_end),
      .end_sum      (csum_end_c2),
      .fragmented   (csum_fragmented_c2),
      .segments_left(csum_segments_c2),
      .udp_short    (csum_udp_short_c2),
      .payload_zero (csum_jumbo_c2),
      .sum_zero     (csum_zero_c2),
      .ip_short     (csum_ip_short_c2)
  );

  // layer validator, against the ip layer before this node
  rpe_validate u_validate (
      .head         (view_1[39:0]),
      .validator    (slot_1.desc.validator),
      .packet_cursor(packet_cursor_1),
      .ip           (slot_1.csum.ip),
      .whole        (slot_1.whole),
      .packet_end   (packet_end_1),
      .fail         (validation_fail_c2),
      .rule         (validation_rule_c2),
      .outer        (outer_check_c2),
      .ip_end       (own_ip_end_c2)
  );

  // next-protocol key, big-endian, right-aligned
  assign key_bytes_c2 = (slot_1.desc.next_bytes > 3'd4) ? 3'd4 : slot_1.desc.next_bytes;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      key_field_c2[i] = view_1[int'(slot_1.desc.next_off)+i];
    end
    unique case (key_bytes_c2)
      3'd0: key_c2 = '0;
      3'd1: key_c2 = {24'h0, key_field_c2[0]};
      3'd2: key_c2 = {16'h0, key_field_c2[0], key_field_c2[1]};
      3'd3: key_c2 = {8'h0, key_field_c2[0], key_field_c2[1], key_field_c2[2]};
      default: key_c2 = {key_field_c2[0], key_field_c2[1], key_field_c2[2], key_field_c2[3]};
    endcase
  end

  assign match_req.valid     = process_1 && !slot_1.desc.leaf;
  assign match_req.epoch     = slot_1.epoch;
  assign match_req.node      = slot_1.desc.node_id;
  assign match_req.key       = key_c2;
  assign match_req.act_index = index_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_2    <= slot_empty(slot_2);
      process_2 <= 1'b0;
    end else if (advance) begin
      slot_2    <= slot_1;
      process_2 <= process_1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      partial_2       <= partial_c2;
      saturate_2      <= saturate_c2;
      flag_total_2    <= flag_total_c2;
      flag_offset_2   <= flag_offset_c2;
      rule_present_2  <= rule_present_c2;
      base_add_2      <= base_add_c2;
      start_2         <= start_c2;
      end_bias_2      <= end_bias_c2;
      short_bias_2    <= short_bias_c2;
      region_bias_2   <= region_bias_c2;
      open_bias_2     <= open_bias_c2;
      region_offset_2 <= 8'(slot_1.cursor + CURSOR_W'(slot_1.desc.tlv_off));
      prof_parity_2   <= prof_parity_1;
      prof_config_2   <= prof_config_1;
      prof_table_2    <= prof_table_1;
      prof_index_2    <= prof_index_1;
      min_fail_2      <= min_fail_c2;
      cond_fail_2     <= cond_fail_c2;
      cond_code_2     <= cond_code_c2;
      count_next_2    <= count_next_c2;
      count_fail_2    <= count_fail_c2;
      depth_next_2    <= depth_next_c2;
      encap_fail_2    <= encap_fail_c2;
      limit_reached_2 <= limit_reached_c2;
      hit_2           <= match_rsp.hit;
      index_2         <= match_rsp.index;
      lookup_parity_2 <= match_req.valid && match_rsp.parity_err;
      lookup_index_2  <= match_rsp.parity_index;
      take_action_2   <= match_req.valid && match_rsp.hit;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      csum_end_2        <= csum_end_c2;
      csum_fragmented_2 <= csum_fragmented_c2;
      csum_segments_2   <= csum_segments_c2;
      csum_udp_short_2  <= csum_udp_short_c2;
      csum_zero_2       <= csum_zero_c2;
      csum_ip_short_2   <= csum_ip_short_c2;
      csum_jumbo_2      <= csum_jumbo_c2;
      packet_cursor_2   <= packet_cursor_1;
      validation_fail_2 <= validation_fail_c2;
      validation_rule_2 <= validation_rule_c2;
      outer_check_2     <= outer_check_c2;
      own_ip_end_2      <= own_ip_end_c2;
    end
  end

  // stage cycle 3
  logic         [WIN_LEN_W-1:0]               header_len_c3;
  logic         [ CURSOR_W-1:0]               node_end_c3;
  logic         [    RULES-1:0][CURSOR_W-1:0] field_start_c3;
  logic                                       region_open_c3;
  logic         [WIN_LEN_W-1:0]               region_len_c3;
  logic                                       passed_c3;
  logic                                       proceed_c3;
  exc_e                                       exc_c3;
  logic         [          3:0]               cond_code_c3;
  logic                                       parity_c3;
  logic                                       truncated_c3;
  logic                                       handover_c3;
  record_t      [    RULES-1:0]               records_c3;
  region_t                                    region_c3;
  hash_choice_t                               hash_choice_c3;
  slot_t                                      slot_c3;

  rpe_node_checks #(
      .PRODUCT_W (PRODUCT_W),
      .FLAG_SUM_W(FLAG_SUM_W),
      .SUM_W     (SUM_W)
  ) u_node_checks (
      .partial      (partial_2),
      .saturate     (saturate_2),
      .len_enable   (slot_2.desc.len_enable),
      .flag_total   (flag_total_2),
      .flag_offset  (flag_offset_2),
      .base_add     (base_add_2),
      .start        (start_2),
      .end_bias     (end_bias_2),
      .short_bias   (short_bias_2),
      .region_bias  (region_bias_2),
      .open_bias    (open_bias_2),
      .leaf         (slot_2.desc.leaf),
      .whole        (slot_2.whole),
      .prof_parity  (prof_parity_2),
      .prof_config  (prof_config_2),
      .min_fail     (min_fail_2),
      .valid_fail   (validation_fail_2),
      .cond_fail    (cond_fail_2),
      .cond_code_in (cond_code_2),
      .count_fail   (count_fail_2),
      .encap_fail   (encap_fail_2),
      .lookup_parity(lookup_parity_2),
      .hit          (hit_2),
      .limit_reached(limit_reached_2),
      .action_parity(match_rsp.action_parity_err),
      .header_len   (header_len_c3),
      .node_end     (node_end_c3),
      .field_start  (field_start_c3),
      .region_open  (region_open_c3),
      .region_len   (region_len_c3),
      .passed       (passed_c3),
      .proceed      (proceed_c3),
      .exc          (exc_c3),
      .cond_code    (cond_code_c3),
      .parity       (parity_c3),
      .truncated    (truncated_c3)
  );

  // a head lane walk is handed over once, with a full window and no head gap. the mode bit is
  // read here, not carried with the slot, because it only changes while the block is empty
  assign handover_c3 = (PASS == 0) && pass_enable && process_2 && slot_2.full && !slot_2.gap &&
      !slot_2.resumed && truncated_c3;

  rpe_rule_records u_rule_records (
      .rule         (slot_2.desc.rule),
      .passed       (passed_c3),
      .cursor       (slot_2.cursor),
      .packet_cursor(packet_cursor_2),
      .header_len   (header_len_c3),
      .node_id      (slot_2.desc.node_id),
      .count        (count_next_2),
      .depth        (depth_next_2),
      .field_start  (field_start_c3),
      .flag_present (rule_present_2),
      .record       (records_c3)
  );

  // checksum layer and checks of a passing node
  csum_state_t csum_c3;

  rpe_csum_capture #(
      .STAGE(STAGE)
  ) u_csum_capture (
      .state        (slot_2.csum),
      .act          (process_2 && passed_c3),
      .kind         (slot_2.desc.csum_kind),
      .cursor       (slot_2.cursor),
      .node_end     (node_end_c3),
      .end_sum      (csum_end_2),
      .fragmented   (csum_fragmented_2),
      .segments_left(csum_segments_2),
      .udp_short    (csum_udp_short_2),
      .payload_zero (csum_jumbo_2),
      .sum_zero     (csum_zero_2),
      .ip_short     (csum_ip_short_2),
      .outer        (outer_check_2),
      .outer_end    (own_ip_end_2),
      .state_next   (csum_c3)
  );

  // tlv region, empty regions are not registered
  always_comb begin
    region_c3 = '0;
    if (passed_c3 && slot_2.desc.tlv_enable && region_open_c3) begin
      region_c3.valid   = 1'b1;
      region_c3.prof    = slot_2.desc.tlv_prof;
      region_c3.offset  = region_offset_2;
      region_c3.length  = region_len_c3;
      region_c3.node_id = slot_2.desc.node_id;
      region_c3.cursor  = slot_2.cursor;
      region_c3.depth   = depth_next_2;
    end
  end

  // hash profile choice of a passing node, at the depth of its frame records
  always_comb begin
    hash_choice_c3 = '0;
    if (passed_c3 && slot_2.desc.hash_enable) begin
      hash_choice_c3.valid = 1'b1;
      hash_choice_c3.prof  = slot_2.desc.hash_prof;
      hash_choice_c3.depth = depth_next_2;
    end
  end

  // parity report, in the order the node checks take them
  always_comb begin
    par_c3 = '0;
    par_c3.valid = 1'b1;
    par_c3.stage = STAGE_W'(STAGE);
    if (prof_parity_2) begin
      par_c3.table_id = prof_table_2;
      par_c3.index    = prof_index_2;
    end else if (lookup_parity_2) begin
      par_c3.table_id = TBL_MATCH;
      par_c3.index    = TABLE_IDX_W'(lookup_index_2);
    end else begin
      par_c3.table_id = TBL_MATCH;
      par_c3.index    = TABLE_IDX_W'(index_2);
    end
  end

  // desc and cursor load on every hit, ahead of the late checks and the action parity, because
  // nothing reads them once the walk has ended, while running, exc and the stop point wait for
  // proceed. a handed-over node must leave desc and cursor as they came, so the handover is the
  // one late term on their load
  always_comb begin
    slot_c3 = slot_2;
    slot_c3.csum = csum_c3;
    if (process_2 && !handover_c3) begin
      slot_c3.records[STAGE]    = records_c3;
      slot_c3.regions[STAGE]    = region_c3;
      slot_c3.hash_trail[STAGE] = hash_choice_c3;
      slot_c3.node_valid[STAGE] = 1'b1;
      slot_c3.node_trail[STAGE] = slot_2.desc.node_id;
      if (passed_c3) begin
        slot_c3.hdr_count = slot_2.hdr_count + 1'b1;
        slot_c3.depth     = depth_next_2;
        slot_c3.count     = count_next_2;
      end
      if (take_action_2) begin
        slot_c3.desc = match_rsp.action;
        if (!slot_2.desc.overlay) begin
          slot_c3.cursor = node_end_c3;
        end
      end
      if (!proceed_c3) begin
        slot_c3.running     = 1'b0;
        slot_c3.exc         = exc_c3;
        slot_c3.cond_code   = cond_code_c3;
        slot_c3.stop_node   = slot_2.desc.node_id;
        slot_c3.stop_cursor = slot_2.cursor;
        if (exc_c3 == EXC_VALIDATION) begin
          slot_c3.validator       = slot_2.desc.validator;
          slot_c3.validation_rule = validation_rule_2;
        end else begin
          slot_c3.validator       = VALID_NONE;
          slot_c3.validation_rule = '0;
        end
        if (parity_c3) begin
          slot_c3.parity_err = 1'b1;
          slot_c3.par        = par_c3;
        end
      end
    end
    if (handover_c3) begin
      slot_c3.running      = 1'b0;
      slot_c3.resumed      = 1'b1;
      slot_c3.resume_stage = STAGE_W'(STAGE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_out <= slot_empty(slot_out);
    end else if (advance) begin
      slot_out <= slot_c3;
    end
  end

endmodule
