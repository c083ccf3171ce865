module rpe_lane_tail
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // walk state past the last stage
    input slot_t slot,

    output region_t     [TLV_ENGINES-1:0] engine_region,
    input  tlv_result_t [TLV_ENGINES-1:0] engine_result,

    output lane_out_t    out,
    output walk_report_t report
);

  localparam int AREA_W = $clog2(MD_FRAMES + 1);
  localparam int RULE_RECORDS = STAGES * RULES;
  localparam int TLV_AREAS = TLV_ENGINES * TLV_RECORDS;
  localparam int RECORDS = RULE_RECORDS + TLV_AREAS;
  localparam int EXTRACT_AT = LAT_TLV_ENGINE - 1;
  localparam int MERGE_AT = LAT_TLV_ENGINE;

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

  always_comb begin
    for (int e = 0; e < TLV_ENGINES; e++) begin
      engine_region[e] = region[e];
      engine_region[e].valid = region[e].valid && (region[e].length <= 9'(TLV_REGION_BYTES));
    end
  end

  // walk status as the stages left it
  status_t walk_status;

  rpe_status_build u_status_build (
      .slot  (slot),
      .status(walk_status)
  );

  // window and records reach the extractor in the cycle the engines answer, and the rest of the
  // walk waits one more cycle for the stop point
  logic    [ LAT_TLV-1:0]                               tail_valid;
  logic    [EXTRACT_AT:0][   WINDOW_W-1:0]              tail_window;
  record_t [EXTRACT_AT:0][     STAGES-1:0][  RULES-1:0] tail_records;
  status_t [  MERGE_AT:0]                               tail_status;
  region_t [  MERGE_AT:0][TLV_ENGINES-1:0]              tail_region;
  logic    [  MERGE_AT:0][TLV_ENGINES-1:0][STAGE_W-1:0] tail_stage;
  trail_t  [  MERGE_AT:0]                               tail_trail;
  trail_t                                               walk_trail;

  assign walk_trail.node_valid = slot.node_valid;
  assign walk_trail.node_trail = slot.node_trail;
  assign walk_trail.par        = slot.par;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= '0;
    end else if (advance) begin
      tail_valid <= {tail_valid[LAT_TLV-2:0], slot.valid};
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
      end
    end else if (advance) begin
      tail_window[0]  <= slot.window;
      tail_records[0] <= slot.records;
      tail_status[0]  <= walk_status;
      tail_region[0]  <= region;
      tail_stage[0]   <= region_stage;
      tail_trail[0]   <= walk_trail;
      for (int i = 1; i <= EXTRACT_AT; i++) begin
        tail_window[i]  <= tail_window[i-1];
        tail_records[i] <= tail_records[i-1];
      end
      for (int i = 1; i <= MERGE_AT; i++) begin
        tail_status[i] <= tail_status[i-1];
        tail_region[i] <= tail_region[i-1];
        tail_stage[i]  <= tail_stage[i-1];
        tail_trail[i]  <= tail_trail[i-1];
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
        parsed[e] <= engine_result[e].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int e = 0; e < TLV_ENGINES; e++) begin
        engine_exc[e] <= engine_result[e].exc;
      end
    end
  end

  // stop point
  status_t                               merge_status;
  logic    [     STAGES-1:0]             group_keep;
  logic    [TLV_ENGINES-1:0][STAGES-1:0] group_after;
  logic    [TLV_ENGINES-1:0]             engine_keep;
  status_t                               status_q;
  logic    [     STAGES-1:0]             group_keep_q;
  logic    [TLV_ENGINES-1:0][STAGES-1:0] group_after_q;
  logic    [TLV_ENGINES-1:0]             engine_keep_q;
  trail_t                                kept_trail;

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
    end else if (advance) begin
      status_q      <= merge_status;
      group_keep_q  <= group_keep;
      group_after_q <= group_after;
      engine_keep_q <= engine_keep;
    end
  end

  // checksums, finished beside assembly
  ip4_result_e [IP4_CHECKS-1:0] csum_ip4;
  l4_part_t    [ L4_CHECKS-1:0] csum_l4;

  rpe_csum_window #(
      .KEEP_AT(LAT_TLV),
      .OUT_AT (LAT_TLV + LAT_ASSEMBLE)
  ) u_csum_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .valid    (slot.valid),
      .window   (slot.window),
      .win_len  (slot.win_len),
      .whole    (slot.whole),
      .gap      (slot.gap),
      .ip4_check(slot.csum.ip4),
      .l4_check (slot.csum.l4),
      .keep     (group_keep_q),
      .ip4      (csum_ip4),
      .l4       (csum_l4)
  );

  // metadata
  lane_out_t assembled;

  rpe_md_assemble #(
      .GROUPS        (STAGES),
      .GROUP_RECORDS (RULES),
      .ENGINES       (TLV_ENGINES),
      .ENGINE_RECORDS(TLV_RECORDS),
      .AREA_W        (AREA_W)
  ) u_md_assemble (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .valid_in   (tail_valid[LAT_TLV-1]),
      .status_in  (status_q),
      .group_keep (group_keep_q),
      .group_after(group_after_q),
      .engine_keep(engine_keep_q),
      .rule_data  (area_data[RULE_RECORDS-1:0]),
      .rule_enable(area_enable[RULE_RECORDS-1:0]),
      .rule_select(area_select[RULE_RECORDS-1:0]),
      .tlv_data   (area_data[RECORDS-1:RULE_RECORDS]),
      .tlv_enable (area_enable[RECORDS-1:RULE_RECORDS]),
      .tlv_select (area_select[RECORDS-1:RULE_RECORDS]),
      .out        (assembled)
  );

  always_comb begin
    out                = assembled;
    out.status.ext.ip4 = csum_ip4;
    out.l4             = csum_l4;
  end

  // walk report, registered beside the lane output
  trail_t [LAT_ASSEMBLE:0] report_trail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_trail <= '0;
    end else if (advance) begin
      report_trail[0] <= tail_valid[MERGE_AT] ? kept_trail : '0;
      for (int i = 1; i <= LAT_ASSEMBLE; i++) begin
        report_trail[i] <= report_trail[i-1];
      end
    end
  end

  always_comb begin
    report            = '0;
    report.valid      = out.valid;
    report.status     = out.status;
    report.node_valid = report_trail[LAT_ASSEMBLE].node_valid;
    report.node_trail = report_trail[LAT_ASSEMBLE].node_trail;
    report.par        = report_trail[LAT_ASSEMBLE].par;
  end

endmodule
