module rpe_lane
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    rpe_head_if.sink       head,
    rpe_match_if.lane      match,
    rpe_prof_if.lane       prof,
    rpe_lane_out_if.source out,
    rpe_report_if.lane     report
);

  localparam int EXTRACT_LAT = 3;
  localparam int EXTRACT_AT = LAT_TLV - EXTRACT_LAT - 1;
  localparam int AREA_W = $clog2(MD_FRAMES + 1);
  localparam int RECORDS = STAGES * RULES;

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
    stage_slot[0].running = head.head.valid && head.head.root_hit && !head.head.root_parity_err;
    stage_slot[0].parity_err = head.head.root_parity_err;
    stage_slot[0].par.valid = head.head.valid && head.head.root_parity_err;
    stage_slot[0].par.table_id = TBL_ROOT;
    stage_slot[0].par.index = ENTRY_IDX_W'(head.head.root_par_index);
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
  end

  // walk
  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    rpe_parse_stage #(
        .STAGE(k)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .advance  (advance),
        .slot_in  (stage_slot[k]),
        .slot_out (stage_slot[k+1]),
        .match_req(match.req[k]),
        .match_rsp(match.rsp[k]),
        .flag_prof(prof.flag),
        .tlv_prof (prof.tlv)
    );
  end

  // status of the finished walk
  status_t walk_status;

  rpe_status_build u_status_build (
      .slot  (stage_slot[STAGES]),
      .status(walk_status)
  );

  // tail cycles of the TLV budget hold the walk result, the extractor runs in the last three
  logic    [ LAT_TLV-1:0]                          tail_valid;
  status_t [ LAT_TLV-1:0]                          tail_status;
  logic    [EXTRACT_AT:0][WINDOW_W-1:0]            tail_window;
  record_t [EXTRACT_AT:0][  STAGES-1:0][RULES-1:0] tail_records;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= '0;
    end else if (advance) begin
      tail_valid <= {tail_valid[LAT_TLV-2:0], stage_slot[STAGES].valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      tail_status <= {tail_status[LAT_TLV-2:0], walk_status};
      tail_window[0] <= stage_slot[STAGES].window;
      tail_records[0] <= stage_slot[STAGES].records;
      for (int i = 1; i <= EXTRACT_AT; i++) begin
        tail_window[i]  <= tail_window[i-1];
        tail_records[i] <= tail_records[i-1];
      end
    end
  end

  // metadata
  logic [RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] area_data;
  logic [RECORDS-1:0][MD_AREA_BYTES-1:0]      area_enable;
  logic [RECORDS-1:0][       AREA_W-1:0]      area_select;

  rpe_md_extract #(
      .RECORDS(RECORDS),
      .AREA_W (AREA_W)
  ) u_md_extract (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .window     (tail_window[EXTRACT_AT]),
      .records    (tail_records[EXTRACT_AT]),
      .area_data  (area_data),
      .area_enable(area_enable),
      .area_select(area_select)
  );

  rpe_md_assemble #(
      .GROUPS       (STAGES),
      .GROUP_RECORDS(RULES),
      .AREA_W       (AREA_W)
  ) u_md_assemble (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .valid_in   (tail_valid[LAT_TLV-1]),
      .status_in  (tail_status[LAT_TLV-1]),
      .area_data  (area_data),
      .area_enable(area_enable),
      .area_select(area_select),
      .out        (out.out)
  );

  // walk report beside the lane output
  always_comb begin
    report.report        = '0;
    report.report.valid  = out.out.valid;
    report.report.status = out.out.status;
  end

endmodule
