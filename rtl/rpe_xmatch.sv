module rpe_xmatch
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // table port
    input  logic                           wr_en,
    input  logic         [ENTRY_IDX_W-1:0] wr_index,
    input  match_store_t                   wr_store,
    input  logic         [ENTRY_IDX_W-1:0] rd_index,
    output match_store_t                   rd_store,

    // lookup, head lanes first and then the second-pass lanes
    input  match_req_t [MATCH_LANES-1:0] req,
    output match_rsp_t [MATCH_LANES-1:0] rsp
);

  localparam int LEVELS = ENTRY_IDX_W;

  match_store_t [ENTRIES-1:0] store;
  logic         [ENTRIES-1:0] entry_bad;

  // lowest set bit, as a tree of pairwise selects
  function automatic logic [ENTRY_IDX_W:0] lowest(input logic [ENTRIES-1:0] bits);
    logic [LEVELS:0][ENTRIES-1:0] level_hit;
    logic [LEVELS:0][ENTRIES-1:0][ENTRY_IDX_W-1:0] level_index;
    level_hit = '0;
    level_index = '0;
    level_hit[0] = bits;
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < (ENTRIES >> level); node++) begin
        level_hit[level][node] = level_hit[level-1][2*node] || level_hit[level-1][2*node+1];
        if (level_hit[level-1][2*node]) begin
          level_index[level][node] = level_index[level-1][2*node];
        end else begin
          level_index[level][node] = level_index[level-1][2*node+1];
          level_index[level][node][level-1] = 1'b1;
        end
      end
    end
    return {level_hit[LEVELS][0], level_index[LEVELS][0]};
  endfunction

  // entry storage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        store[i] <= '0;
      end
    end else if (wr_en) begin
      store[wr_index] <= wr_store;
    end
  end

  assign rd_store = store[rd_index];

  // the check reads the stored bits, to be current from the cycle after a write and to see an
  // upset stored bit
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_bad[i] = ((^store[i].entry) != store[i].tag.parity) ||
          (store[i].tag.member != store[i].tag.member_check);
    end
  end

  for (genvar lane = 0; lane < MATCH_LANES; lane++) begin : g_lane
    logic [  ENTRIES-1:0] match;
    logic [  ENTRIES-1:0] in_use;
    logic [ENTRY_IDX_W:0] first_hit;
    logic [ENTRY_IDX_W:0] first_bad;

    // comparators
    always_comb begin
      for (int i = 0; i < ENTRIES; i++) begin
        match[i] = req[lane].valid && store[i].tag.member[req[lane].epoch] &&
            (((req[lane].node ^ store[i].entry.node_value) & store[i].entry.node_mask) == '0) &&
            (((req[lane].key ^ store[i].entry.key_value) & store[i].entry.key_mask) == '0);
        in_use[i] = req[lane].valid &&
            (store[i].tag.member[req[lane].epoch] || store[i].tag.member_check[req[lane].epoch]);
      end
    end

    // lowest index wins, for the hit and for the reported parity error
    assign first_hit = lowest(match);
    assign first_bad = lowest(in_use & entry_bad);

    always_comb begin
      rsp[lane] = '0;
      rsp[lane].hit = first_hit[ENTRY_IDX_W];
      rsp[lane].index = first_hit[ENTRY_IDX_W-1:0];
      rsp[lane].parity_err = first_bad[ENTRY_IDX_W];
      rsp[lane].parity_index = first_bad[ENTRY_IDX_W-1:0];
      rsp[lane].action = store[req[lane].act_index].entry.action;
      rsp[lane].action_parity_err = entry_bad[req[lane].act_index];
    end
  end

endmodule
