module rpe_lane_tail
  import rpe_pkg::*;
#(
    parameter int PASS = 0
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // walk state past the last stage
    input slot_t slot,

    output region_t     [TLV_ENGINES-1:0] engine_region,
    input  tlv_result_t [TLV_ENGINES-1:0] engine_result,

    /* verilator lint_off UNUSEDSIGNAL */
    // membership and parity of the hash profiles were checked by the stages
    input hash_store_t [HASH_PROFILES-1:0] hash_prof,
    /* verilator lint_on UNUSEDSIGNAL */

    // head lane output of the packet, LAT_TLV cycles after its slot, in the second-pass lane
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_out_t partial,
    /* verilator lint_on UNUSEDSIGNAL */

    output lane_out_t    out,
    output walk_report_t report
);

  localparam int AREA_W = $clog2(MD_FRAMES + 1);
  localparam int RULE_RECORDS = STAGES * RULES;
  localparam int TLV_AREAS = TLV_ENGINES * TLV_RECORDS;
  localparam int RECORDS = RULE_RECORDS + TLV_AREAS;
  localparam int EXTRACT_AT = LAT_TLV_ENGINE - 1;
  localparam int MERGE_AT = LAT_TLV_ENGINE;
  localparam int PARTIAL_AT = LAT_TLV;
  localparam bit SECOND = PASS != 0;

  typedef struct packed {
    logic [IP4_CHECKS-1:0] ip4;
    logic [L4_CHECKS-1:0]  l4;
    logic                  outer;
  } take_t;

  // the handover node and everything after it run in the second pass
  function automatic logic first_pass(input logic resumed, input logic [STAGE_W-1:0] resume_stage,
                                      input logic [STAGE_W-1:0] stage);
    return SECOND && resumed && (stage < resume_stage);
  endfunction

  // first two regions in walk order
  region_t [TLV_ENGINES-1:0]              region;
  logic    [TLV_ENGINES-1:0][STAGE_W-1:0] region_stage;

  always_comb begin
    int taken;
    taken        = 0;
    region       = '0;
    region_stage = '0;
    for (int k = 0; k < STAGES; k++) begin
      if (slot.valid && slot.regions[k].valid && (taken < TLV_ENGINES)) begin
        region[taken]       = slot.regions[k];
        region_stage[taken] = STAGE_W'(k);
        taken               = taken + 1;
      end
    end
  end

  // checks of first-pass nodes, taken from the partial result
  take_t take;

  // a region of the first pass was parsed there, so its engine is not run again and counts as
  // parsed without an exception
  logic [TLV_ENGINES-1:0] skipped;

  always_comb begin
    for (int e = 0; e < TLV_ENGINES; e++) begin
      engine_region[e] = region[e];
      engine_region[e].valid = region[e].valid && (region[e].length <= 9'(TLV_REGION_BYTES));
      skipped[e] = engine_region[e].valid && first_pass(slot.resumed, slot.resume_stage,
                                                        region_stage[e]);
      if (skipped[e]) begin
        engine_region[e].valid = 1'b0;
      end
    end
  end

  // walk status as the stages left it
  status_t walk_status;

  rpe_status_build #(
      .PASS(PASS)
  ) u_status_build (
      .slot  (slot),
      .status(walk_status)
  );

  // window and records reach the extractor in the cycle the engines answer, and the rest of the
  // walk waits one more cycle for the stop point
  logic         [ LAT_TLV-1:0]                               tail_valid;
  logic         [EXTRACT_AT:0][TLV_ENGINES-1:0]              tail_skipped;
  /* verilator lint_off UNUSEDSIGNAL */
  // head lanes take no check from a partial result
  take_t        [ LAT_TLV-1:0]                               tail_take;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [EXTRACT_AT:0][   WINDOW_W-1:0]              tail_window;
  record_t      [EXTRACT_AT:0][     STAGES-1:0][  RULES-1:0] tail_records;
  status_t      [  MERGE_AT:0]                               tail_status;
  region_t      [  MERGE_AT:0][TLV_ENGINES-1:0]              tail_region;
  logic         [  MERGE_AT:0][TLV_ENGINES-1:0][STAGE_W-1:0] tail_stage;
  trail_t       [  MERGE_AT:0]                               tail_trail;
  hash_choice_t [  MERGE_AT:0][     STAGES-1:0]              tail_hash;
  trail_t                                                    walk_trail;

  assign walk_trail.node_valid = slot.node_valid;
  assign walk_trail.node_trail = slot.node_trail;
  assign walk_trail.par        = slot.par;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid   <= '0;
      tail_skipped <= '0;
      tail_take    <= '0;
    end else if (advance) begin
      tail_valid   <= {tail_valid[LAT_TLV-2:0], slot.valid};
      tail_skipped <= {tail_skipped[EXTRACT_AT-1:0], slot.valid ? skipped : '0};
      tail_take    <= {tail_take[LAT_TLV-2:0], slot.valid ? take : '0};
    end
  end

  // reset clears the valid bits and leaves the data unreset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i <= EXTRACT_AT; i++) begin
        for (int k = 0; k < STAGES; k++) begin
          for (int r = 0; r < RULES; r++) begin
            tail_records[i][k][r].valid <= 1'b0;
          end
        end
      end
      for (int i = 0; i <= MERGE_AT; i++) begin
        tail_status[i].region_valid <= '0;
        tail_status[i].tlv_unparsed <= 1'b0;
        for (int e = 0; e < TLV_ENGINES; e++) begin
          tail_region[i][e].valid <= 1'b0;
        end
        tail_trail[i].node_valid <= '0;
        tail_trail[i].par.valid  <= 1'b0;
        for (int k = 0; k < STAGES; k++) begin
          tail_hash[i][k].valid <= 1'b0;
        end
      end
    end else if (advance) begin
      tail_window[0]  <= slot.window;
      tail_records[0] <= slot.records;
      tail_status[0]  <= walk_status;
      tail_region[0]  <= region;
      tail_stage[0]   <= region_stage;
      tail_trail[0]   <= walk_trail;
      tail_hash[0]    <= slot.hash_trail;
      for (int i = 1; i <= EXTRACT_AT; i++) begin
        tail_window[i]  <= tail_window[i-1];
        tail_records[i] <= tail_records[i-1];
      end
      for (int i = 1; i <= MERGE_AT; i++) begin
        tail_status[i] <= tail_status[i-1];
        tail_region[i] <= tail_region[i-1];
        tail_stage[i]  <= tail_stage[i-1];
        tail_trail[i]  <= tail_trail[i-1];
        tail_hash[i]   <= tail_hash[i-1];
      end
    end
  end

  // rule records and tlv records extracted together
  record_t [RECORDS-1:0]                         records;
  logic    [RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] area_data;
  logic    [RECORDS-1:0][MD_AREA_BYTES-1:0]      area_enable;
  logic    [RECORDS-1:0][       AREA_W-1:0]      area_select;

  always_comb begin
    records[RULE_RECORDS-1:0] = tail_records[EXTRACT_AT];
    for (int e = 0; e < TLV_ENGINES; e++) begin
      for (int r = 0; r < TLV_RECORDS; r++) begin
        records[RULE_RECORDS+e*TLV_RECORDS+r] = engine_result[e].records[r];
        records[RULE_RECORDS+e*TLV_RECORDS+r].valid = engine_result[e].valid &&
            engine_result[e].records[r].valid;
      end
    end
  end

  rpe_md_extract #(
      .RECORDS(RECORDS),
      .AREA_W (AREA_W)
  ) u_md_extract (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .window     (tail_window[EXTRACT_AT]),
      .records    (records),
      .area_data  (area_data),
      .area_enable(area_enable),
      .area_select(area_select)
  );

  // engine outcome
  logic [TLV_ENGINES-1:0] parsed;
  exc_e [TLV_ENGINES-1:0] engine_exc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parsed <= '0;
    end else if (advance) begin
      for (int e = 0; e < TLV_ENGINES; e++) begin
        parsed[e] <= engine_result[e].valid || tail_skipped[EXTRACT_AT][e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int e = 0; e < TLV_ENGINES; e++) begin
        engine_exc[e] <= tail_skipped[EXTRACT_AT][e] ? EXC_NONE : engine_result[e].exc;
      end
    end
  end

  // stop point
  status_t                                    merge_status;
  logic         [     STAGES-1:0]             group_keep;
  logic         [TLV_ENGINES-1:0][STAGES-1:0] group_after;
  logic         [TLV_ENGINES-1:0]             engine_keep;
  status_t                                    status_q;
  logic         [     STAGES-1:0]             group_keep_q;
  logic         [TLV_ENGINES-1:0][STAGES-1:0] group_after_q;
  logic         [TLV_ENGINES-1:0]             engine_keep_q;
  hash_choice_t [     STAGES-1:0]             hash_trail_q;
  trail_t                                     kept_trail;

  rpe_tlv_merge #(
      .ENGINES(TLV_ENGINES)
  ) u_tlv_merge (
      .walk_status (tail_status[MERGE_AT]),
      .region      (tail_region[MERGE_AT]),
      .region_stage(tail_stage[MERGE_AT]),
      .parsed      (parsed),
      .exc         (engine_exc),
      .status      (merge_status),
      .group_keep  (group_keep),
      .group_after (group_after),
      .engine_keep (engine_keep)
  );

  always_comb begin
    kept_trail = tail_trail[MERGE_AT];
    for (int k = 0; k < STAGES; k++) begin
      if (!group_keep[k]) begin
        kept_trail.node_valid[k] = 1'b0;
        kept_trail.node_trail[k] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q.region_valid <= '0;
      status_q.tlv_unparsed <= 1'b0;
      for (int k = 0; k < STAGES; k++) begin
        hash_trail_q[k].valid <= 1'b0;
      end
    end else if (advance) begin
      status_q      <= merge_status;
      hash_trail_q  <= tail_valid[MERGE_AT] ? tail_hash[MERGE_AT] : '0;
      group_keep_q  <= group_keep;
      group_after_q <= group_after;
      engine_keep_q <= engine_keep;
    end
  end

  // checksums, finished beside assembly. checks taken by first-pass nodes come with the
  // partial result and are not summed again
  ip4_check_t      [IP4_CHECKS-1:0] ip4_check;
  l4_check_t       [ L4_CHECKS-1:0] l4_check;
  outer_check_t                     outer_check;
  ip4_result_e     [IP4_CHECKS-1:0] csum_ip4;
  l4_part_t        [ L4_CHECKS-1:0] csum_l4;
  ip_length_part_t                  csum_ip_length;

  always_comb begin
    ip4_check   = slot.csum.ip4;
    l4_check    = slot.csum.l4;
    outer_check = slot.csum.outer;
    take        = '0;
    for (int i = 0; i < IP4_CHECKS; i++) begin
      take.ip4[i] = slot.csum.ip4[i].valid &&
          first_pass(slot.resumed, slot.resume_stage, slot.csum.ip4[i].stage);
      ip4_check[i].valid = slot.csum.ip4[i].valid && !take.ip4[i];
    end
    for (int j = 0; j < L4_CHECKS; j++) begin
      take.l4[j] = slot.csum.l4[j].valid &&
          first_pass(slot.resumed, slot.resume_stage, slot.csum.l4[j].stage);
      l4_check[j].valid = slot.csum.l4[j].valid && !take.l4[j];
    end
    take.outer = slot.csum.outer.valid &&
        first_pass(slot.resumed, slot.resume_stage, slot.csum.outer.stage);
    outer_check.valid = slot.csum.outer.valid && !take.outer;
  end

  rpe_csum_window #(
      .PASS   (PASS),
      .KEEP_AT(LAT_TLV),
      .OUT_AT (LAT_TLV + LAT_ASSEMBLE)
  ) u_csum_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .valid      (slot.valid),
      .window     (slot.window),
      .win_len    (slot.win_len),
      .whole      (slot.whole),
      .gap        (slot.gap),
      .base       (slot.base),
      .ip4_check  (ip4_check),
      .l4_check   (l4_check),
      .outer_check(outer_check),
      .keep       (group_keep_q),
      .ip4        (csum_ip4),
      .l4         (csum_l4),
      .ip_length  (csum_ip_length)
  );

  // second pass onto the partial result
  logic                             accept;
  status_t                          block_status;
  ip4_result_e     [IP4_CHECKS-1:0] lane_ip4;
  l4_part_t        [ L4_CHECKS-1:0] lane_l4;
  ip_length_part_t                  lane_ip_length;

  if (SECOND) begin : g_merge
    rpe_pass_merge #(
        .CHECK_AT(LAT_ASSEMBLE)
    ) u_pass_merge (
        .clk              (clk),
        .rst_n            (rst_n),
        .advance          (advance),
        .valid            (tail_valid[PARTIAL_AT-1]),
        .walk_status      (status_q),
        .partial_valid    (partial.valid),
        .partial_status   (partial.status),
        .partial_l4       (partial.l4),
        .partial_ip_length(partial.ip_length),
        .ip4_take         (tail_take[PARTIAL_AT-1].ip4),
        .l4_take          (tail_take[PARTIAL_AT-1].l4),
        .outer_take       (tail_take[PARTIAL_AT-1].outer),
        .accept           (accept),
        .status           (block_status),
        .own_ip4          (csum_ip4),
        .own_l4           (csum_l4),
        .own_ip_length    (csum_ip_length),
        .ip4              (lane_ip4),
        .l4               (lane_l4),
        .ip_length        (lane_ip_length)
    );
  end else begin : g_head
    assign accept         = tail_valid[PARTIAL_AT-1];
    assign block_status   = status_q;
    assign lane_ip4       = csum_ip4;
    assign lane_l4        = csum_l4;
    assign lane_ip_length = csum_ip_length;
  end

  // metadata
  lane_out_t assembled;

  rpe_md_assemble #(
      .GROUPS        (STAGES),
      .GROUP_RECORDS (RULES),
      .ENGINES       (TLV_ENGINES),
      .ENGINE_RECORDS(TLV_RECORDS),
      .AREA_W        (AREA_W)
  ) u_md_assemble (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .valid_in     (accept),
      .status_in    (block_status),
      .initial_block(SECOND ? partial.md : '0),
      .group_keep   (group_keep_q),
      .group_after  (group_after_q),
      .engine_keep  (engine_keep_q),
      .rule_data    (area_data[RULE_RECORDS-1:0]),
      .rule_enable  (area_enable[RULE_RECORDS-1:0]),
      .rule_select  (area_select[RULE_RECORDS-1:0]),
      .tlv_data     (area_data[RECORDS-1:RULE_RECORDS]),
      .tlv_enable   (area_enable[RECORDS-1:RULE_RECORDS]),
      .tlv_select   (area_select[RECORDS-1:RULE_RECORDS]),
      .out          (assembled)
  );

  // hash profile of the last kept node that names one
  hash_choice_t                    choice;
  hash_choice_t [LAT_ASSEMBLE-1:0] choice_q;
  logic         [ HASH_PROF_W-1:0] hash_index;

  always_comb begin
    choice = '0;
    for (int k = 0; k < STAGES; k++) begin
      if (hash_trail_q[k].valid && group_keep_q[k]) begin
        choice = hash_trail_q[k];
      end
    end
    if (!accept) begin
      choice = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT_ASSEMBLE; i++) begin
        choice_q[i].valid <= 1'b0;
      end
    end else if (advance) begin
      choice_q[0] <= choice;
      for (int i = 1; i < LAT_ASSEMBLE; i++) begin
        choice_q[i] <= choice_q[i-1];
      end
    end
  end

  // the profile is read in the cycle before the block is ready, and the hash follows it
  localparam int CHOSEN_AT = LAT_ASSEMBLE - 2;

  if (LAT_HASH != 1 || LAT_ASSEMBLE < 2) begin : g_hash_latency_check
    $error("rpe_lane_tail: the hash takes exactly one cycle after assembly");
  end

  logic              hash_valid;
  logic [HASH_W-1:0] hash;

  rpe_toeplitz u_toeplitz (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .prof_valid(choice_q[CHOSEN_AT].valid),
      .prof      (hash_prof[choice_q[CHOSEN_AT].prof].entry),
      .depth     (choice_q[CHOSEN_AT].depth),
      .md        (assembled.md),
      .hash_valid(hash_valid),
      .hash      (hash)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      hash_index <= choice_q[CHOSEN_AT+1].prof;
    end
  end

  // lane output, one cycle behind the assembled block for the hash
  lane_out_t finished;
  lane_out_t finished_q;

  always_comb begin
    finished                = assembled;
    finished.status.ext.ip4 = lane_ip4;
    finished.l4             = lane_l4;
    finished.ip_length      = lane_ip_length;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_q <= '0;
    end else if (advance) begin
      finished_q <= finished;
    end
  end

  always_comb begin
    out                       = finished_q;
    out.status.ext.hash_valid = hash_valid;
    out.status.ext.hash_prof  = hash_valid ? hash_index : '0;
    out.status.ext.hash       = hash;
  end

  // walk report, registered beside the lane output
  trail_t [LAT_ASSEMBLE+LAT_HASH:0] report_trail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_trail <= '0;
    end else if (advance) begin
      report_trail[0] <= tail_valid[MERGE_AT] ? kept_trail : '0;
      report_trail[1] <= accept ? report_trail[0] : '0;
      for (int i = 2; i <= LAT_ASSEMBLE + LAT_HASH; i++) begin
        report_trail[i] <= report_trail[i-1];
      end
    end
  end

  always_comb begin
    report            = '0;
    report.valid      = out.valid;
    report.status     = out.status;
    report.node_valid = report_trail[LAT_ASSEMBLE+LAT_HASH].node_valid;
    report.node_trail = report_trail[LAT_ASSEMBLE+LAT_HASH].node_trail;
    report.par        = report_trail[LAT_ASSEMBLE+LAT_HASH].par;
  end

endmodule
