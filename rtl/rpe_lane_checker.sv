module rpe_lane_checker
  import rpe_pkg::*;
#(
    parameter int PASS = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         advance,
    input logic         walk_valid,
    input logic         walk_running,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the flags and head fields of the partial result are checked
    input lane_out_t    partial,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_out_t    out,
    input walk_report_t report,

    input slot_t [STAGES:0] stage_slot,
    input logic [LAT_TLV-1:0] tail_valid,
    input record_t [LAT_TLV_ENGINE-1:0][STAGES-1:0][RULES-1:0] tail_records,
    input region_t [LAT_TLV_ENGINE:0][TLV_ENGINES-1:0] tail_region,
    input status_t [LAT_TLV_ENGINE:0] tail_status,
    input trail_t [LAT_TLV_ENGINE:0] tail_trail,
    input logic [STATUS_REGIONS-1:0] merge_region_valid,
    input logic merge_unparsed,

    input region_t     [TLV_ENGINES-1:0]                       engine_region,
    input tlv_result_t [TLV_ENGINES-1:0]                       engine_result,
    input logic        [TLV_ENGINES-1:0][TLV_REGION_BYTES-1:0] engine_starts
);

  localparam int PARTIAL_AT = LAT_TLV;
  localparam int PARTIAL_TO_OUT = LAT_ASSEMBLE + LAT_HASH;

  typedef struct packed {
    logic                 valid;
    logic                 epoch;
    logic [WIN_LEN_W-1:0] win_len;
    logic                 trunc;
    logic                 mac_err;
    logic                 gap;
    logic                 full;
    logic                 whole;
  } shadow_t;

  typedef struct packed {
    logic                valid;
    logic [STAGE_W-1:0]  resume_stage;
    logic [CURSOR_W-1:0] base;
  } handover_t;

  // shadow of the head fields carried through the fixed latency. the second-pass lane takes
  // them from the partial result instead
  shadow_t   [      LAT_LANE-1:0] shadow;
  shadow_t                        shadow_in;
  shadow_t                        shadow_out;
  shadow_t   [PARTIAL_TO_OUT-1:0] head_fields;
  shadow_t                        head_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // head lanes compare the epoch with the slot and take no partial result
  shadow_t                        head_out;
  handover_t [    PARTIAL_AT-1:0] handover;
  /* verilator lint_on UNUSEDSIGNAL */
  handover_t                      handover_in;

  assign shadow_in.valid   = stage_slot[0].valid;
  assign shadow_in.epoch   = stage_slot[0].epoch;
  assign shadow_in.win_len = stage_slot[0].win_len;
  assign shadow_in.trunc   = stage_slot[0].trunc;
  assign shadow_in.mac_err = stage_slot[0].mac_err;
  assign shadow_in.gap     = stage_slot[0].gap;
  assign shadow_in.full    = stage_slot[0].full;
  assign shadow_in.whole   = stage_slot[0].whole;
  assign shadow_out        = shadow[LAT_LANE-1];

  always_comb begin
    head_in         = '0;
    head_in.valid   = tail_valid[PARTIAL_AT-1] && partial.valid && partial.status.resumed;
    head_in.win_len = partial.status.win_len;
    head_in.trunc   = partial.status.trunc;
    head_in.mac_err = partial.status.mac_err;
    head_in.gap     = partial.status.gap;
    head_in.full    = partial.status.full;
    head_out        = (PASS != 0) ? head_fields[PARTIAL_TO_OUT-1] : shadow_out;
  end

  assign handover_in.valid = stage_slot[STAGES].valid && stage_slot[STAGES].resumed;
  assign handover_in.resume_stage = stage_slot[STAGES].resume_stage;
  assign handover_in.base = stage_slot[STAGES].base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow      <= '0;
      head_fields <= '0;
      handover    <= '0;
    end else if (advance) begin
      shadow <= {shadow[LAT_LANE-2:0], shadow_in};
      head_fields <= {head_fields[PARTIAL_TO_OUT-2:0], head_in};
      handover <= {handover[PARTIAL_AT-2:0], handover_in};
    end
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid == (shadow_out.valid && ((PASS == 0) || head_out.valid)));

  a_head_fields_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid |-> (out.status.epoch == shadow_out.epoch) &&
      (out.status.win_len == head_out.win_len) && (out.status.trunc == head_out.trunc) &&
      (out.status.mac_err == head_out.mac_err) && (out.status.gap == head_out.gap) &&
      (out.status.full == head_out.full));

  // handover point, and the partial result of the same packet beside the second-pass tail
  if (PASS == 0) begin : g_head
    a_resumed_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        out.valid && out.status.resumed |-> (out.status.exc == EXC_NONE));

    a_not_resumed_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !out.status.resumed |-> (out.status.resume_stage == '0) &&
        (out.status.resume_cursor == '0));

    // a packet held whole in the head window has its outer ip end checked at its node
    a_outer_not_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        out.ip_length.pending |-> out.valid && !shadow_out.whole);

    a_head_stop_cursor :
    assert property (@(posedge clk) disable iff (!rst_n) !out.status.stop_cursor_hi);

    for (genvar k = 0; k < STATUS_REGIONS; k++) begin : g_offset
      a_head_offset :
      assert property (@(posedge clk) disable iff (!rst_n) !out.status.region[k].offset_hi);
    end
  end else begin : g_second
    a_resumed_set :
    assert property (@(posedge clk) disable iff (!rst_n) out.valid |-> out.status.resumed);

    a_partial_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        partial.valid && partial.status.resumed |-> handover[PARTIAL_AT-1].valid &&
        (partial.status.resume_stage == handover[PARTIAL_AT-1].resume_stage) &&
        (partial.status.resume_cursor == handover[PARTIAL_AT-1].base));
  end

  // walk ends inside the stages
  a_walk_ended :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> !walk_running);

  // status word
  a_bubble_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out.valid |-> (out.md == '0) && (out.status == '0) && (out.l4 == '0) &&
      (out.ip_length == '0));

  a_bubble_no_outer :
  assert property (@(posedge clk) disable iff (!rst_n) !out.valid |-> out.ip_length == '0);

  a_outer_end_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out.ip_length.pending |-> out.ip_length.ip_end == '0);

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out.status.reserved == '0) && (out.status.reserved_hi == '0));

  a_unparsed_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.status.tlv_unparsed == |out.status.region_valid);

  a_condition_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.status.cond_code != '0 |-> out.status.exc == EXC_CONDITION);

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

  assign rule_limit = rule_count(out.status.ext.validator);

  a_validation_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out.status.ext.validator != VALID_NONE) || (out.status.ext.validation_rule != '0) |->
      out.status.exc == EXC_VALIDATION);

  a_validation_rule_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && (out.status.exc == EXC_VALIDATION) |->
      (out.status.ext.validation_rule != '0) &&
      (int'(out.status.ext.validation_rule) <= rule_limit));

  a_none_has_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && (out.status.exc == EXC_NONE) && !(out.status.resumed && (PASS == 0)) |->
      out.status.hdr_count != '0);

  a_parity_exception :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && (out.status.exc == EXC_PARITY) |-> out.status.parity_err);

  a_no_root_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && (out.status.exc == EXC_NO_ROOT) |->
      (out.md == '0) && (out.status.stop_node == '0) && (out.status.stop_cursor == '0) &&
      (out.status.hdr_count == '0) && (out.status.depth == '0) && (out.status.region_valid == '0));

  // a region slot above the header count would belong to a node that failed or was discarded
  a_region_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid |-> (out.status.region_valid >> out.status.hdr_count) == '0);

  a_tlv_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && ((out.status.exc == EXC_TLV_LENGTH) || (out.status.exc == EXC_TLV_LIMIT)) |->
      (out.status.hdr_count != '0) && (report.node_valid ==
      STAGES'((1 << out.status.hdr_count) - 1)));

  // walk report
  function automatic logic [NODE_W-1:0] last_node(input logic [STAGES-1:0] node_valid,
                                                  input logic [STAGES-1:0][NODE_W-1:0] node_trail);
    logic [NODE_W-1:0] node;
    node = '0;
    for (int k = 0; k < STAGES; k++) begin
      if (node_valid[k]) begin
        node = node_trail[k];
      end
    end
    return node;
  endfunction

  a_report_beside_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      (report.valid == out.valid) && (report.status == out.status));

  // the parity flag shows exactly the walks that report to PAR_STATUS
  a_parity_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      report.valid |-> report.status.parity_err == report.par.valid);

  a_parity_flag_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      report.valid && report.par.valid |->
      (report.status.exc == EXC_PARITY) || (report.status.exc == EXC_TLV_LENGTH) ||
      (report.status.exc == EXC_TLV_LIMIT));

  a_report_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      !report.valid |-> (report.node_valid == '0) && (report.node_trail == '0) &&
      (report.par == '0));

  a_report_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      (report.node_valid & (report.node_valid + 1'b1)) == '0);

  // a handed-over walk has not stopped yet, so the head lane's partial result has no stop node
  a_report_stop_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      report.valid && (report.node_valid != '0) && !((PASS == 0) && report.status.resumed) |->
      last_node(
      report.node_valid, report.node_trail
  ) == report.status.stop_node);

  // tlv engines
  logic [TLV_ENGINES-1:0][LAT_TLV_ENGINE-1:0] requested;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= '0;
    end else if (advance) begin
      for (int e = 0; e < TLV_ENGINES; e++) begin
        requested[e] <= {requested[e][LAT_TLV_ENGINE-2:0], engine_region[e].valid};
      end
    end
  end

  for (genvar e = 0; e < TLV_ENGINES; e++) begin : g_engine
    a_region_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_region[e].valid |-> (engine_region[e].length != '0) &&
        (engine_region[e].length <= 9'(TLV_REGION_BYTES)));

    // every region starts with a tlv at its first byte
    a_result_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_result[e].valid |-> requested[e][LAT_TLV_ENGINE-1] && engine_starts[e][0]);
  end

  // a slot without a packet carries no valid bit, hash trail included, from the first cycle
  // after reset
  for (genvar k = 0; k <= STAGES; k++) begin : g_slot
    logic              clear;
    logic [STAGES-1:0] trail_valid;
    logic [STAGES-1:0] trail_ahead;

    assign clear = stage_slot[k] == slot_empty(stage_slot[k]);

    always_comb begin
      for (int j = 0; j < STAGES; j++) begin
        trail_valid[j] = stage_slot[k].hash_trail[j].valid;
        trail_ahead[j] = trail_valid[j] && (j >= k) && !((PASS != 0) &&
            stage_slot[k].resumed && (STAGE_W'(j) < stage_slot[k].resume_stage));
      end
    end

    a_empty_slot_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !stage_slot[k].valid |-> clear);

    a_empty_hash_trail_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !stage_slot[k].valid |-> trail_valid == '0);

    // a choice only from a node this walk processed, at a stage already passed
    a_hash_trail_in_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((trail_valid & ~stage_slot[k].node_valid) == '0) && (trail_ahead == '0));
  end

  for (genvar i = 0; i <= LAT_TLV_ENGINE; i++) begin : g_tail
    logic flagged;

    always_comb begin
      flagged = (tail_status[i].region_valid != '0) || tail_status[i].tlv_unparsed ||
          (tail_trail[i].node_valid != '0) || tail_trail[i].par.valid;
      for (int e = 0; e < TLV_ENGINES; e++) begin
        flagged |= tail_region[i][e].valid;
      end
    end

    a_empty_tail_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !tail_valid[i] |-> !flagged);
  end

  a_empty_merge_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tail_valid[LAT_TLV-1] |-> (merge_region_valid == '0) && !merge_unparsed);

  for (genvar i = 0; i < LAT_TLV_ENGINE; i++) begin : g_tail_records
    logic flagged;

    always_comb begin
      flagged = 1'b0;
      for (int k = 0; k < STAGES; k++) begin
        for (int r = 0; r < RULES; r++) begin
          flagged |= tail_records[i][k][r].valid;
        end
      end
    end

    a_empty_records_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !tail_valid[i] |-> !flagged);
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_region
    a_region_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out.status.region[k].reserved == '0) &&
        (out.status.region_valid[k] || (out.status.region[k] == '0)));
  end

endmodule

bind rpe_lane rpe_lane_checker #(
    .PASS(PASS)
) u_lane_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .advance           (advance),
    .partial           (u_tail.partial),
    .walk_valid        (stage_slot[STAGES].valid),
    .walk_running      (stage_slot[STAGES].running),
    .stage_slot        (stage_slot),
    .tail_valid        (u_tail.tail_valid),
    .tail_records      (u_tail.tail_records),
    .tail_region       (u_tail.tail_region),
    .tail_status       (u_tail.tail_status),
    .tail_trail        (u_tail.tail_trail),
    .merge_region_valid(u_tail.status_q.region_valid),
    .merge_unparsed    (u_tail.status_q.tlv_unparsed),
    .out               (out.out),
    .report            (report.report),
    .engine_region     (engine_region),
    .engine_result     (engine_result),
    .engine_starts     (engine_starts)
);
