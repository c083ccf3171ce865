module rpe_parse_stage_checker
  import rpe_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int PASS = 0,
    parameter int PRODUCT_W = 13,
    parameter int FLAG_SUM_W = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  advance,
    input logic                                  pass_enable,
    input slot_t                                 slot_in,
    input slot_t                                 slot_1,
    input slot_t                                 slot_2,
    input slot_t                                 slot_out,
    input logic                                  match_valid,
    input logic                                  node_process,
    input logic                                  node_passed,
    input logic                                  node_handover,
    input exc_e                                  node_exc,
    input logic  [ CURSOR_W-1:0]                 node_cursor,
    input logic  [WIN_LEN_W-1:0]                 node_win_len,
    input logic                                  len_enable,
    input logic  [          7:0]                 len_add,
    input logic  [          7:0]                 min_len,
    input logic  [          3:0][ PRODUCT_W-1:0] partial,
    input logic  [          1:0][FLAG_SUM_W-1:0] flag_total,
    input logic  [ CURSOR_W-1:0]                 node_end
);

  // shadow of the incoming slot, three advances deep
  slot_t [2:0] shadow;
  logic  [2:0] shadow_process;
  logic  [2:0] shadow_live;
  logic  [2:0] shadow_mode;
  logic        walked;
  logic        skipped;

  // the second pass walks a slot from its resume stage on
  assign walked  = slot_in.valid && slot_in.running &&
      ((PASS == 0) || (32'(slot_in.resume_stage) <= STAGE));
  assign skipped = slot_in.valid && slot_in.running && !walked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_process <= '0;
      shadow_live    <= '0;
    end else if (advance) begin
      shadow_process <= {shadow_process[1:0], walked};
      shadow_live    <= {shadow_live[1:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && advance) begin
      shadow      <= {shadow[1:0], slot_in};
      shadow_mode <= {shadow_mode[1:0], pass_enable};
    end
  end

  // pass result of the node leaving the stage
  logic out_processed;
  logic out_passed;
  logic out_handover;
  exc_e out_exc;

  assign out_processed = shadow_process[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_passed   <= 1'b0;
      out_handover <= 1'b0;
    end else if (advance) begin
      out_passed   <= node_process && node_passed;
      out_handover <= node_process && node_handover;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_exc <= node_exc;
    end
  end

  // the handover takes every truncation of a head lane node in mode on, once per walk
  logic  expect_handover;
  slot_t handed;

  assign expect_handover = (PASS == 0) && shadow_mode[2] && shadow[2].full && !shadow[2].gap &&
      !shadow[2].resumed && (out_exc == EXC_TRUNCATED);

  always_comb begin
    handed              = shadow[2];
    handed.running      = 1'b0;
    handed.resumed      = 1'b1;
    handed.resume_stage = STAGE_W'(STAGE);
  end

  // full-width end of the node in stage cycle 3, added in plain order
  int reference_end;

  always_comb begin
    reference_end = int'(node_cursor) + int'(flag_total[0]) + int'(flag_total[1]);
    if (len_enable) begin
      reference_end += int'(len_add);
      for (int k = 0; k < 4; k++) begin
        reference_end += int'(partial[k]);
      end
    end else begin
      reference_end += int'(min_len);
    end
  end

  // a slot without a packet enters the stage with its valid bits cleared
  slot_t sent;
  logic  own_records_valid;
  logic  other_state_kept;

  assign sent = shadow[2].valid ? shadow[2] : slot_empty(shadow[2]);

  always_comb begin
    own_records_valid = 1'b0;
    for (int r = 0; r < RULES; r++) begin
      own_records_valid |= slot_out.records[STAGE][r].valid;
    end
    other_state_kept = (slot_out.window == shadow[2].window) &&
        (slot_out.win_len == shadow[2].win_len) && (slot_out.whole == shadow[2].whole) &&
        (slot_out.epoch == shadow[2].epoch) && (slot_out.valid == shadow[2].valid) &&
        (slot_out.full == shadow[2].full) && (slot_out.gap == shadow[2].gap) &&
        (slot_out.base == shadow[2].base) && (slot_out.lane == shadow[2].lane) &&
        (slot_out.deep_index == shadow[2].deep_index);
    for (int k = 0; k < STAGES; k++) begin
      if (k != STAGE) begin
        other_state_kept &= (slot_out.records[k] == sent.records[k]) &&
            (slot_out.regions[k] == sent.regions[k]) &&
            (slot_out.hash_trail[k] == sent.hash_trail[k]);
      end
    end
  end

  // hash profile choice of the node leaving the stage
  hash_choice_t choice_want;

  always_comb begin
    choice_want = '0;
    if (out_passed && shadow[2].desc.hash_enable) begin
      choice_want.valid = 1'b1;
      choice_want.prof  = shadow[2].desc.hash_prof;
      choice_want.depth = slot_out.depth;
    end
  end

  // checksum state
  function automatic logic csum_any_valid(input csum_state_t state);
    logic any;
    any = state.ip.valid;
    for (int i = 0; i < IP4_CHECKS; i++) any |= state.ip4[i].valid;
    for (int i = 0; i < L4_CHECKS; i++) any |= state.l4[i].valid;
    any |= state.outer.valid;
    return any;
  endfunction

  csum_state_t csum_before;
  csum_state_t csum_after;
  logic        csum_ordered;
  logic        csum_kept;
  logic        csum_new_ok;
  logic        csum_layer_clean;

  logic        csum_out_any;

  assign csum_out_any = csum_any_valid(slot_out.csum);
  assign csum_before  = shadow[2].csum;
  assign csum_after   = slot_out.csum;

  always_comb begin
    csum_ordered = 1'b1;
    csum_kept    = 1'b1;
    csum_new_ok  = 1'b1;
    for (int i = 1; i < IP4_CHECKS; i++) begin
      csum_ordered &= !csum_after.ip4[i].valid || csum_after.ip4[i-1].valid;
    end
    for (int i = 1; i < L4_CHECKS; i++) begin
      csum_ordered &= !csum_after.l4[i].valid || csum_after.l4[i-1].valid;
    end
    for (int i = 0; i < IP4_CHECKS; i++) begin
      if (csum_before.ip4[i].valid) begin
        csum_kept &= (csum_after.ip4[i] == csum_before.ip4[i]);
      end else if (csum_after.ip4[i].valid) begin
        csum_new_ok &= (csum_after.ip4[i].stage == STAGE_W'(STAGE)) &&
            (csum_after.ip4[i].start == shadow[2].cursor) &&
            (csum_after.ip4[i].start <= csum_after.ip4[i].stop) &&
            (WIN_LEN_W'(csum_after.ip4[i].stop) <= slot_out.win_len);
      end
    end
    for (int i = 0; i < L4_CHECKS; i++) begin
      if (csum_before.l4[i].valid) begin
        csum_kept &= (csum_after.l4[i] == csum_before.l4[i]);
      end else if (csum_after.l4[i].valid) begin
        csum_new_ok &= (csum_after.l4[i].stage == STAGE_W'(STAGE)) &&
            (csum_after.l4[i].start == shadow[2].cursor) &&
            (csum_after.l4[i].kind == shadow[2].desc.csum_kind) &&
            (csum_after.l4[i].unverified || csum_after.l4[i].to_end ||
             (IP_END_W'(shadow[2].base) + IP_END_W'(csum_after.l4[i].start) <=
              csum_after.l4[i].range_end)) &&
            (csum_after.l4[i].ip_before_base == csum_before.ip.before_base) &&
            (csum_after.l4[i].ip_addr_sum == csum_before.ip.addr_sum) &&
            (!csum_after.l4[i].to_end ||
             (csum_after.l4[i].kind == CSUM_ICMPV4 && !csum_after.l4[i].ip_valid));
      end
    end
    if (csum_before.outer.valid) begin
      csum_kept &= (csum_after.outer == csum_before.outer);
    end else if (csum_after.outer.valid) begin
      csum_new_ok &= (csum_after.outer.stage == STAGE_W'(STAGE)) && !csum_before.ip.valid &&
          !shadow[2].whole && ((shadow[2].desc.validator == VALID_IPV4) ||
          (shadow[2].desc.validator == VALID_IPV6));
    end
    csum_layer_clean = csum_after.ip.valid || (csum_after.ip == '0);
  end

  // highest rule code of each validator
  function automatic int rule_count(input validator_e validator);
    unique case (validator)
      VALID_IPV4, VALID_IPV6: return 4;
      VALID_TCP, VALID_UDP, VALID_GRE, VALID_VXLAN: return 2;
      VALID_GENEVE: return 1;
      default: return 0;
    endcase
  endfunction

  int rule_limit;

  assign rule_limit = rule_count(slot_out.validator);

  // slots without a walk pass unchanged
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_live[2] && !shadow_process[2] |-> slot_out == sent);


  a_csum_only_with_packet :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_out.valid |-> !csum_out_any);

  a_csum_checks_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid |-> csum_ordered);

  // the capture reads an absent layer as all zero
  a_csum_absent_layer_zero :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid |-> csum_layer_clean);

  a_csum_checks_kept :
  assert property (@(posedge clk) disable iff (!rst_n) out_processed |-> csum_kept);

  a_csum_new_checks :
  assert property (@(posedge clk) disable iff (!rst_n) out_processed |-> csum_new_ok);

  a_csum_failed_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && !out_passed |-> csum_after == csum_before);

  a_other_state_kept :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_live[2] |-> other_state_kept);

  a_running_without_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_out.valid && slot_out.running |-> slot_out.exc == EXC_NONE);

  a_failed_node_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && !out_passed && !out_handover |->
      !own_records_valid && !slot_out.regions[STAGE].valid && !slot_out.hash_trail[STAGE].valid &&
      !slot_out.running);

  a_hash_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && !out_handover |-> slot_out.hash_trail[STAGE] == choice_want);

  a_hash_report_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && (slot_out.par != shadow[2].par) && (slot_out.par.table_id == TBL_HASH) |->
      shadow[2].desc.hash_enable && (slot_out.par.index == TABLE_IDX_W'(shadow[2].desc.hash_prof)));

  a_passed_node_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_process && node_passed |-> reference_end <= int'(node_win_len));

  a_node_end_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_process && node_passed |-> node_end == CURSOR_W'(reference_end));

  a_cursor_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && slot_out.running |-> slot_out.cursor <= slot_out.win_len);

  a_truncation_only_without_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && slot_out.exc == EXC_TRUNCATED |-> !slot_out.whole);

  a_header_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed |-> slot_out.hdr_count == shadow[2].hdr_count + HDR_COUNT_W'(out_passed));

  a_stop_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && !slot_out.running && !out_handover |->
      slot_out.stop_node == shadow[2].desc.node_id && slot_out.stop_cursor == shadow[2].cursor);

  a_parity_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && slot_out.exc == EXC_PARITY |-> slot_out.parity_err);

  // validation
  a_validation_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_out.valid && ((slot_out.validator != VALID_NONE) || (slot_out.validation_rule != '0)) |->
      (slot_out.exc == EXC_VALIDATION) && !slot_out.running);

  a_validation_rule_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_out.valid && (slot_out.exc == EXC_VALIDATION) |-> (slot_out.validation_rule != '0) &&
      (int'(slot_out.validation_rule) <= rule_limit));

  a_validation_without_validator :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && (shadow[2].desc.validator == VALID_NONE) |-> out_exc != EXC_VALIDATION);

  // a failing validator ends the walk at its own node and writes nothing
  a_validation_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && (out_exc == EXC_VALIDATION) |->
      !out_passed && !out_handover && (slot_out.exc == EXC_VALIDATION) &&
      (slot_out.validator == shadow[2].desc.validator) && (csum_after == csum_before) &&
      (slot_out.depth == shadow[2].depth) && (slot_out.count == shadow[2].count));

  a_leaf_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && !slot_out.running && slot_out.exc == EXC_NONE && !out_handover |->
      out_passed && shadow[2].desc.leaf);

  // second pass
  // the mode bit changes only while the block is empty
  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) slot_1.valid || slot_2.valid |-> $stable(
      pass_enable
  ));

  a_handover_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed |-> out_handover == expect_handover);

  a_handover_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_handover |-> slot_out == handed);

  a_resume_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_live[2] && !out_handover |->
      (slot_out.resumed == sent.resumed) && (slot_out.resume_stage == sent.resume_stage));

  a_ipv4_end_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && out_passed && (shadow[2].desc.csum_kind == CSUM_IPV4) |->
      !csum_after.ip.end_unknown);

  a_new_layer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_processed && out_passed &&
      ((shadow[2].desc.csum_kind == CSUM_IPV4) || (shadow[2].desc.csum_kind == CSUM_IPV6)) |->
      !csum_after.ip.before_base);

  c_handover :
  cover property (@(posedge clk) disable iff (!rst_n) out_handover);

  c_resume_below :
  cover property (@(posedge clk) disable iff (!rst_n) advance && skipped);

  if (STAGE == STAGES - 1) begin : g_last
    a_last_stage_stops :
    assert property (@(posedge clk) disable iff (!rst_n) out_processed |-> !slot_out.running);
  end

  a_request_only_for_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid |-> shadow_process[0] && !shadow[0].desc.leaf);

  a_reset_empties :
  assert property (@(posedge clk) !rst_n |=> !slot_out.valid && !csum_out_any);

  // no valid bit in a slot without a packet
  logic slots_clear;

  assign slots_clear = (slot_1.valid || (slot_1 == slot_empty(
      slot_1
  ))) && (slot_2.valid || (slot_2 == slot_empty(
      slot_2
  ))) && (slot_out.valid || (slot_out == slot_empty(
      slot_out
  )));

  a_empty_slot_clear :
  assert property (@(posedge clk) disable iff (!rst_n) slots_clear);

endmodule

bind rpe_parse_stage rpe_parse_stage_checker #(
    .STAGE(STAGE),
    .PASS(PASS),
    .PRODUCT_W(PRODUCT_W),
    .FLAG_SUM_W(FLAG_SUM_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .pass_enable  (pass_enable),
    .slot_in      (slot_in),
    .slot_1       (slot_1),
    .slot_2       (slot_2),
    .slot_out     (slot_out),
    .match_valid  (match_req.valid),
    .node_process (process_2),
    .node_passed  (passed_c3),
    .node_handover(handover_c3),
    .node_exc     (exc_c3),
    .node_cursor  (slot_2.cursor),
    .node_win_len (slot_2.win_len),
    .len_enable   (slot_2.desc.len_enable),
    .len_add      (slot_2.desc.len_add),
    .min_len      (slot_2.desc.min_len),
    .partial      (partial_2),
    .flag_total   (flag_total_2),
    .node_end     (node_end_c3)
);
