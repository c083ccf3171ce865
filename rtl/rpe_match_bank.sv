module rpe_match_bank
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpe_tbl_if.bank   tbl,
    rpe_match_if.bank lane_0,
    rpe_match_if.bank lane_1,
    rpe_match_if.bank lane_2
);

  // both head lanes and the second-pass lane
  localparam int LANES = SEGMENTS + 1;

  match_store_t [STAGES-1:0] rd_store;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    match_req_t [LANES-1:0] req;
    match_rsp_t [LANES-1:0] rsp;

    assign req[0] = lane_0.req[stage];
    assign req[1] = lane_1.req[stage];
    assign req[2] = lane_2.req[stage];
    assign lane_0.rsp[stage] = rsp[0];
    assign lane_1.rsp[stage] = rsp[1];
    assign lane_2.rsp[stage] = rsp[2];

    rpe_xmatch #(
        .LANES(LANES)
    ) u_xmatch (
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
