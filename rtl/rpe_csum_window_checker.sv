module rpe_csum_window_checker
  import rpe_pkg::*;
#(
    parameter int PASS    = 0,
    parameter int KEEP_AT = LAT_TLV,
    parameter int OUT_AT  = LAT_TLV + LAT_ASSEMBLE
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             advance,
    input logic                             valid,
    input logic                             whole,
    input logic                             gap,
    input logic            [  CURSOR_W-1:0] base,
    input ip4_check_t      [IP4_CHECKS-1:0] ip4_check,
    input l4_check_t       [ L4_CHECKS-1:0] l4_check,
    input outer_check_t                     outer_check,
    input logic            [    STAGES-1:0] keep,
    input ip4_result_e     [IP4_CHECKS-1:0] ip4,
    input l4_part_t        [ L4_CHECKS-1:0] l4,
    input ip_length_part_t                  ip_length
);

  typedef struct packed {
    logic                  valid;
    logic                  whole;
    logic                  gap;
    logic [CURSOR_W-1:0]   base;
    logic [IP4_CHECKS-1:0] ip4_valid;
    logic [L4_CHECKS-1:0]  l4_valid;
    logic [L4_CHECKS-1:0]  l4_unverified;
    logic [L4_CHECKS-1:0]  l4_no_sum;
    logic [L4_CHECKS-1:0]  l4_to_end;
    logic [IP4_CHECKS-1:0] ip4_dropped;
    logic [L4_CHECKS-1:0]  l4_dropped;
    logic                  outer_valid;
    logic                  outer_dropped;
    logic [IP_END_W-1:0]   outer_end;
  } shadow_t;

  typedef struct packed {
    logic [IP4_CHECKS-1:0][STAGE_W-1:0] ip4;
    logic [L4_CHECKS-1:0][STAGE_W-1:0]  l4;
    logic [STAGE_W-1:0]                 outer;
  } stages_t;

  // slot facts carried to the output, with the stop point added on the way
  shadow_t [ OUT_AT:1] shadow;
  shadow_t             shadow_in;
  shadow_t             shadow_kept;
  shadow_t             shadow_out;
  stages_t [KEEP_AT:1] stage;
  stages_t             stage_in;

  always_comb begin
    shadow_in             = '0;
    shadow_in.valid       = valid;
    shadow_in.whole       = whole;
    shadow_in.gap         = gap;
    shadow_in.base        = (PASS != 0) ? base : '0;
    stage_in              = '0;
    shadow_in.outer_valid = valid && outer_check.valid;
    shadow_in.outer_end   = outer_check.ip_end;
    stage_in.outer        = outer_check.stage;
    for (int i = 0; i < IP4_CHECKS; i++) begin
      shadow_in.ip4_valid[i] = valid && ip4_check[i].valid;
      stage_in.ip4[i]        = ip4_check[i].stage;
    end
    for (int j = 0; j < L4_CHECKS; j++) begin
      shadow_in.l4_valid[j]      = valid && l4_check[j].valid;
      stage_in.l4[j]             = l4_check[j].stage;
      shadow_in.l4_unverified[j] = l4_check[j].unverified;
      shadow_in.l4_no_sum[j]     = l4_check[j].no_sum;
      shadow_in.l4_to_end[j]     = l4_check[j].to_end;
    end
  end

  always_comb begin
    shadow_kept = shadow[KEEP_AT];
    for (int i = 0; i < IP4_CHECKS; i++) begin
      shadow_kept.ip4_dropped[i] = (int'(stage[KEEP_AT].ip4[i]) >= STAGES) ||
          !keep[int'(stage[KEEP_AT].ip4[i])%STAGES];
    end
    for (int j = 0; j < L4_CHECKS; j++) begin
      shadow_kept.l4_dropped[j] = (int'(stage[KEEP_AT].l4[j]) >= STAGES) ||
          !keep[int'(stage[KEEP_AT].l4[j])%STAGES];
    end
    shadow_kept.outer_dropped = (int'(stage[KEEP_AT].outer) >= STAGES) ||
        !keep[int'(stage[KEEP_AT].outer)%STAGES];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      stage  <= '0;
    end else if (advance) begin
      stage[1] <= stage_in;
      for (int k = 2; k <= KEEP_AT; k++) begin
        stage[k] <= stage[k-1];
      end
      shadow[1] <= shadow_in;
      for (int k = 2; k <= OUT_AT; k++) begin
        shadow[k] <= (k == KEEP_AT + 1) ? shadow_kept : shadow[k-1];
      end
    end
  end

  assign shadow_out = shadow[OUT_AT];

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ip4) && !$isunknown(l4));

  a_outer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ip_length));

  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(ip4) && $stable(l4));

  a_outer_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(ip_length));

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_out.valid |-> (ip4 == '0) && (l4 == '0) && (ip_length == '0));

  // the outer ip end is pending exactly when a counting node set it, and only for a packet that
  // its window does not hold whole
  a_outer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ip_length.pending == (shadow_out.outer_valid && !shadow_out.outer_dropped));

  a_outer_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ip_length.ip_end == (ip_length.pending ? shadow_out.outer_end : '0));

  a_outer_not_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ip_length.pending |-> !shadow_out.whole);

  for (genvar i = 0; i < IP4_CHECKS; i++) begin : g_ip4
    a_ip4_code :
    assert property (@(posedge clk) disable iff (!rst_n) ip4[i] != 2'd3);

    // a check that no counting node took reads as none, any other is good or bad
    a_ip4_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ip4[i] != IP4_NONE) == (shadow_out.ip4_valid[i] && !shadow_out.ip4_dropped[i]));
  end

  for (genvar j = 0; j < L4_CHECKS; j++) begin : g_l4
    a_l4_untaken :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!shadow_out.l4_valid[j] || shadow_out.l4_dropped[j]) |-> (l4[j] == '0));

    a_l4_rule_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_out.l4_valid[j] && !shadow_out.l4_dropped[j] |->
        (shadow_out.l4_unverified[j] ? (l4[j].result == L4_UNVERIFIED) && !l4[j].pending :
         shadow_out.l4_no_sum[j] ? (l4[j] == '0) : 1'b1));

    // a pending check carries only its partial sum and range, a finished one only its result
    a_l4_pending_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        l4[j].pending |->
        (l4[j].result == L4_NONE) && (l4[j].to_end ? (l4[j].range_end == '0) :
         (int'(l4[j].range_end) > int'(shadow_out.base) +
          (shadow_out.gap ? SEG_BYTES : WINDOW_BYTES))));

    a_l4_finished_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        !l4[j].pending |-> (l4[j].sum == '0) && (l4[j].range_end == '0) && !l4[j].to_end &&
        (l4[j].nonzero_from == '0));

    // only a second-pass range starts past the window
    if (PASS == 0) begin : g_first_pass
      a_l4_no_offset :
      assert property (@(posedge clk) disable iff (!rst_n) l4[j].nonzero_from == '0);
    end

    // a packet held whole finishes every check in the lane
    a_l4_whole :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_out.whole |-> !l4[j].pending);

    a_l4_to_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        l4[j].pending |-> (l4[j].to_end == shadow_out.l4_to_end[j]));
  end

endmodule

bind rpe_csum_window rpe_csum_window_checker #(
    .PASS   (PASS),
    .KEEP_AT(KEEP_AT),
    .OUT_AT (OUT_AT)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .advance    (advance),
    .valid      (valid),
    .whole      (whole),
    .gap        (gap),
    .base       (base),
    .ip4_check  (ip4_check),
    .l4_check   (l4_check),
    .outer_check(outer_check),
    .keep       (keep),
    .ip4        (ip4),
    .l4         (l4),
    .ip_length  (ip_length)
);
