module rpe_lane
  import rpe_pkg::*;
#(
    parameter int PASS = 0,
    parameter int LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic pass_enable,

    rpe_head_if.sink       head,
    rpe_match_if.lane      match,
    rpe_prof_if.lane       prof,
    rpe_lane_out_if.source out,
    rpe_report_if.lane     report,

    // the second-pass lane enters handed-over slots and merges onto the head lane's result, and
    // head lanes hand over the slot past their last stage
    input  slot_t     resume_slot,
    input  lane_out_t partial,
    output slot_t     pass_slot
);

  if ((PASS != 0) && (PASS != 1)) begin : g_pass_check
    $error("rpe_lane: PASS must be 0 or 1");
  end

  // entry slot
  slot_t [STAGES:0] stage_slot;

  always_comb begin
    stage_slot[0] = '0;
    stage_slot[0].valid = head.head.valid;
    stage_slot[0].window = head.head.window;
    stage_slot[0].win_len = head.head.win_len;
    stage_slot[0].whole = head.head.whole;
    stage_slot[0].full = head.head.full;
    stage_slot[0].trunc = head.head.trunc;
    stage_slot[0].gap = head.head.gap;
    stage_slot[0].mac_err = head.head.mac_err;
    stage_slot[0].port = head.head.port;
    stage_slot[0].epoch = head.head.epoch;
    stage_slot[0].lane = 1'(LANE);
    stage_slot[0].deep_index = head.head.deep_index;
    stage_slot[0].running = head.head.valid && head.head.root_hit && !head.head.root_parity_err;
    stage_slot[0].parity_err = head.head.root_parity_err;
    stage_slot[0].par.valid = head.head.valid && head.head.root_parity_err;
    stage_slot[0].par.table_id = TBL_ROOT;
    stage_slot[0].par.index = TABLE_IDX_W'(head.head.root_par_index);
    stage_slot[0].desc = head.head.root.root;
    stage_slot[0].header_limit = head.head.root.header_limit;
    stage_slot[0].encap_limit = head.head.root.encap_limit;
    stage_slot[0].count_limit = head.head.root.count_limit;

    // parity is checked ahead of the root match itself
    if (head.head.root_parity_err) begin
      stage_slot[0].exc = EXC_PARITY;
    end else if (!head.head.root_hit) begin
      stage_slot[0].exc = EXC_NO_ROOT;
    end else begin
      stage_slot[0].exc = EXC_NONE;
    end

    // the second-pass lane enters from the handover instead
    if (PASS != 0) begin
      stage_slot[0] = resume_slot;
    end
  end

  // hash profile membership for the stage checks
  logic [HASH_PROFILES-1:0][EPOCHS-1:0] hash_member;

  always_comb begin
    for (int i = 0; i < HASH_PROFILES; i++) begin
      hash_member[i] = prof.hash[i].tag.member;
    end
  end

  // walk
  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    rpe_parse_stage #(
        .STAGE(k),
        .PASS (PASS)
    ) u_stage (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance),
        .pass_enable(pass_enable),
        .slot_in    (stage_slot[k]),
        .slot_out   (stage_slot[k+1]),
        .match_req  (match.req[k]),
        .match_rsp  (match.rsp[k]),
        .flag_prof  (prof.flag),
        .tlv_prof   (prof.tlv),
        .hash_member(hash_member),
        .hash_good  (prof.hash_good)
    );
  end

  // tlv engines, then extraction, merge and status
  region_t     [TLV_ENGINES-1:0]                       engine_region;
  tlv_result_t [TLV_ENGINES-1:0]                       engine_result;
  /* verilator lint_off UNUSEDSIGNAL */
  // the tlv starts are read only by the bound checker
  logic        [TLV_ENGINES-1:0][TLV_REGION_BYTES-1:0] engine_starts;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar e = 0; e < TLV_ENGINES; e++) begin : g_engine
    rpe_tlv u_tlv (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance(advance),
        .window (stage_slot[STAGES].window),
        .region (engine_region[e]),
        .prof   (prof.tlv[engine_region[e].prof].entry),
        .result (engine_result[e]),
        .starts (engine_starts[e])
    );
  end

  rpe_lane_tail #(
      .PASS(PASS)
  ) u_tail (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .slot         (stage_slot[STAGES]),
      .partial      (partial),
      .engine_region(engine_region),
      .engine_result(engine_result),
      .hash_prof    (prof.hash),
      .out          (out.out),
      .report       (report.report)
  );

  assign pass_slot = stage_slot[STAGES];

endmodule
