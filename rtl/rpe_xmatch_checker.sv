module rpe_xmatch_checker
  import rpe_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           wr_en,
    input logic         [ENTRY_IDX_W-1:0] wr_index,
    input match_store_t                   wr_store,
    input logic         [ENTRY_IDX_W-1:0] rd_index,
    input match_store_t                   rd_store,
    input match_req_t   [MATCH_LANES-1:0] req,
    input match_rsp_t   [MATCH_LANES-1:0] rsp
);

  // shadow of the entries, filled from the write port
  match_store_t [ENTRIES-1:0] shadow;
  logic         [ENTRIES-1:0] shadow_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        shadow[i] <= '0;
      end
    end else if (wr_en) begin
      shadow[wr_index] <= wr_store;
    end
  end

  // parity as a count of ones, membership copies compared bit by bit
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      shadow_bad[i] = (1'($countones(shadow[i].entry)) != shadow[i].tag.parity);
      for (int e = 0; e < EPOCHS; e++) begin
        if (shadow[i].tag.member[e] != shadow[i].tag.member_check[e]) begin
          shadow_bad[i] = 1'b1;
        end
      end
    end
  end

  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) rd_store == shadow[rd_index]);

  for (genvar lane = 0; lane < MATCH_LANES; lane++) begin : g_lane
    logic                   expect_hit;
    logic [ENTRY_IDX_W-1:0] expect_index;
    logic                   expect_parity;
    logic [ENTRY_IDX_W-1:0] expect_parity_index;

    // first matching member in index order, field bits compared one at a time
    always_comb begin
      expect_hit    = 1'b0;
      expect_index  = '0;
      expect_parity = 1'b0;
      expect_parity_index = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        logic candidate;
        candidate = shadow[i].tag.member[req[lane].epoch];
        for (int b = 0; b < NODE_W; b++) begin
          if (shadow[i].entry.node_mask[b] &&
              (req[lane].node[b] != shadow[i].entry.node_value[b])) begin
            candidate = 1'b0;
          end
        end
        for (int b = 0; b < KEY_W; b++) begin
          if (shadow[i].entry.key_mask[b] && (req[lane].key[b] != shadow[i].entry.key_value[b])) begin
            candidate = 1'b0;
          end
        end
        if (candidate && !expect_hit) begin
          expect_hit   = 1'b1;
          expect_index = ENTRY_IDX_W'(i);
        end
        if ((shadow[i].tag.member[req[lane].epoch] || shadow[i].tag.member_check[req[lane].epoch]) &&
            shadow_bad[i] && !expect_parity) begin
          expect_parity = 1'b1;
          expect_parity_index = ENTRY_IDX_W'(i);
        end
      end
    end

    a_hit_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) rsp[lane].hit |-> req[lane].valid);

    a_parity_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) rsp[lane].parity_err |-> req[lane].valid);

    a_hit_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[lane].valid |-> rsp[lane].hit == expect_hit);

    a_lowest_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].hit |-> rsp[lane].index == expect_index);

    a_hit_is_member :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].hit |-> shadow[rsp[lane].index].tag.member[req[lane].epoch]);

    a_parity_of_members :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[lane].valid |-> rsp[lane].parity_err == expect_parity);

    a_action_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].action == shadow[req[lane].act_index].entry.action);

    a_parity_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[lane].valid && rsp[lane].parity_err |-> rsp[lane].parity_index == expect_parity_index);

    // exact in every cycle, the one right after a write included
    a_action_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].action_parity_err == shadow_bad[req[lane].act_index]);

    c_hit :
    cover property (@(posedge clk) disable iff (!rst_n) rsp[lane].hit);

    c_parity :
    cover property (@(posedge clk) disable iff (!rst_n) req[lane].valid && rsp[lane].parity_err);
  end

endmodule

bind rpe_xmatch rpe_xmatch_checker u_xmatch_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (wr_en),
    .wr_index(wr_index),
    .wr_store(wr_store),
    .rd_index(rd_index),
    .rd_store(rd_store),
    .req     (req),
    .rsp     (rsp)
);
