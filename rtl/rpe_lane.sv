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
  slot_t            head_slot;

  always_comb begin
    head_slot = '0;
    head_slot.valid = head.head.valid;
    head_slot.window = head.head.window;
    head_slot.win_len = head.head.win_len;
    head_slot.whole = head.head.whole;
    head_slot.full = head.head.full;
    head_slot.trunc = head.head.trunc;
    head_slot.gap = head.head.gap;
    head_slot.mac_err = head.head.mac_err;
    head_slot.port = head.head.port;
    head_slot.epoch = head.head.epoch;
    head_slot.lane = 1'(LANE);
    head_slot.deep_index = head.head.deep_index;
    head_slot.running = head.head.valid && head.head.root_hit && !head.head.root_parity_err;
    head_slot.parity_err = head.head.root_parity_err;
    head_slot.par.valid = head.head.valid && head.head.root_parity_err;
    head_slot.par.table_id = TBL_ROOT;
    head_slot.par.index = TABLE_IDX_W'(head.head.root_par_index);
    head_slot.desc = head.head.root.root;
    head_slot.header_limit = head.head.root.header_limit;
    head_slot.encap_limit = head.head.root.encap_limit;
    head_slot.count_limit = head.head.root.count_limit;

    // parity is checked ahead of the root match itself
    if (head.head.root_parity_err) begin
      head_slot.exc = EXC_PARITY;
    end else if (!head.head.root_hit) begin
      head_slot.exc = EXC_NO_ROOT;
    end else begin
      head_slot.exc = EXC_NONE;
    end
  end

  always_comb begin
    if (PASS == 0) begin
      stage_slot[0] = head_slot;
    end else begin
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
