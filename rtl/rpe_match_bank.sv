module rpe_match_bank
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpe_tbl_if.bank   tbl,
    rpe_match_if.bank lane[MATCH_LANES]
);

  match_store_t [STAGES-1:0] rd_store;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    match_req_t [MATCH_LANES-1:0] req;
    match_rsp_t [MATCH_LANES-1:0] rsp;

    for (genvar i = 0; i < MATCH_LANES; i++) begin : g_lane
      assign req[i] = lane[i].req[stage];
      assign lane[i].rsp[stage] = rsp[i];
    end

    rpe_xmatch u_xmatch (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_en   (tbl.wr_en && (tbl.wr_stage == STAGE_W'(stage))),
        .wr_index(tbl.wr_index),
        .wr_store(tbl.wr_store),
        .rd_index(tbl.rd_index),
        .rd_store(rd_store[stage]),
        .req     (req),
        .rsp     (rsp)
    );
  end

  // stage numbers past the last read as zero
  always_comb begin
    tbl.rd_store = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (tbl.rd_stage == STAGE_W'(stage)) begin
        tbl.rd_store = rd_store[stage];
      end
    end
  end

endmodule
