module rpe_lane_checker
  import rpe_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      advance,
    input logic      head_valid,
    input logic      head_epoch,
    input logic      walk_valid,
    input logic      walk_running,
    input lane_out_t out
);

  // shadow of the fixed latency
  logic [LAT_LANE-1:0] shadow_valid;
  logic [LAT_LANE-1:0] shadow_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_epoch <= '0;
    end else if (advance) begin
      shadow_valid <= {shadow_valid[LAT_LANE-2:0], head_valid};
      shadow_epoch <= {shadow_epoch[LAT_LANE-2:0], head_epoch};
    end
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out.valid == shadow_valid[LAT_LANE-1]);

  a_epoch_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid |-> out.status.epoch == shadow_epoch[LAT_LANE-1]);

  a_held_while_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(out));

  // walk ends inside the stages
  a_walk_ended :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> !walk_running);

  // status word
  a_bubble_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out.valid |-> (out.md == '0) && (out.status == '0));

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out.status.reserved == '0) && (out.status.reserved_hi == '0));

  a_unparsed_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.status.tlv_unparsed == |out.status.region_valid);

  a_condition_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.status.cond_code != '0 |-> out.status.exc == EXC_CONDITION);

  a_no_root_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      out.valid && (out.status.exc == EXC_NO_ROOT) |->
      (out.md == '0) && (out.status.stop_node == '0) && (out.status.stop_cursor == '0) &&
      (out.status.hdr_count == '0) && (out.status.depth == '0) && (out.status.region_valid == '0));

  for (genvar k = 0; k < STAGES; k++) begin : g_region
    a_region_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        (out.status.region[k].reserved == '0) &&
        (out.status.region_valid[k] || (out.status.region[k] == '0)));
  end

endmodule

bind rpe_lane rpe_lane_checker u_lane_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .advance     (advance),
    .head_valid  (head.head.valid),
    .head_epoch  (head.head.epoch),
    .walk_valid  (stage_slot[STAGES].valid),
    .walk_running(stage_slot[STAGES].running),
    .out         (out.out)
);
