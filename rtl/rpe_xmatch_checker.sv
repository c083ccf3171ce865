module rpe_xmatch_checker
  import rpe_pkg::*;
#(
    parameter int LANES = SEGMENTS
) (
    input logic                       clk,
    input logic                       rst_n,
    input match_store_t [ENTRIES-1:0] store,
    input logic         [ENTRIES-1:0] entry_bad,
    input match_req_t   [  LANES-1:0] req,
    input match_rsp_t   [  LANES-1:0] rsp
);

  // stored-bit checks, one cycle behind the storage
  logic [ENTRIES-1:0] bad_now;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      bad_now[i] = ((^store[i].entry) ^ store[i].tag.parity) ||
          (store[i].tag.member != store[i].tag.member_check);
    end
  end

  logic [ENTRIES-1:0] bad_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_expect <= '0;
    end else begin
      bad_expect <= bad_now;
    end
  end

  a_bad_tracks_store :
  assert property (@(posedge clk) disable iff (!rst_n) entry_bad == bad_expect);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [ENTRIES-1:0] expect_match;
    logic [ENTRIES-1:0] expect_use;
    logic               expect_hit;
    int                 expect_index;

    always_comb begin
      expect_index = 0;
      for (int i = ENTRIES - 1; i >= 0; i--) begin
        expect_match[i] = store[i].tag.member[req[lane].epoch] &&
            ((req[lane].node & store[i].entry.node_mask) ==
             (store[i].entry.node_value & store[i].entry.node_mask)) &&
            ((req[lane].key & store[i].entry.key_mask) ==
             (store[i].entry.key_value & store[i].entry.key_mask));
        expect_use[i] = store[i].tag.member[req[lane].epoch] ||
            store[i].tag.member_check[req[lane].epoch];
        if (expect_match[i]) begin
          expect_index = i;
        end
      end
      expect_hit = |expect_match;
    end

    a_hit_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) rsp[lane].hit |-> req[lane].valid);

    a_hit_is_member :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].hit |-> store[rsp[lane].index].tag.member[req[lane].epoch]);

    a_hit_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[lane].valid |-> rsp[lane].hit == expect_hit);

    a_lowest_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].hit |-> int'(rsp[lane].index) == expect_index);

    a_parity_of_members :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[lane].valid |-> rsp[lane].parity_err == |(expect_use & entry_bad));

    a_action_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp[lane].action == store[req[lane].act_index].entry.action);
  end

endmodule

bind rpe_xmatch rpe_xmatch_checker #(
    .LANES(LANES)
) u_xmatch_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .store    (store),
    .entry_bad(entry_bad),
    .req      (req),
    .rsp      (rsp)
);
