module rpe_egress_checker
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic                line_valid,
    input logic [SEGMENTS-1:0] line_sop,
    input logic [SEGMENTS-1:0] meta_valid,
    input logic [SEGMENTS-1:0] lane_valid,
    input logic                push,

    input logic                            tvalid,
    input logic                            tready,
    input logic [              BEAT_W-1:0] tdata,
    input logic [            SEGMENTS-1:0] tsop,
    input logic [            SEGMENTS-1:0] teop,
    input logic [SEGMENTS*SEG_COUNT_W-1:0] tcount,
    input logic [            SEGMENTS-1:0] terr,
    input logic [     SEGMENTS*PORT_W-1:0] tport,
    input logic [            SEGMENTS-1:0] ttrunc,
    input logic [       SEGMENTS*MD_W-1:0] tmeta,
    input logic [   SEGMENTS*STATUS_W-1:0] tstatus
);

  // advance enable
  a_advance_after_reset :
  assert property (@(posedge clk) !rst_n |=> advance);
  a_advance_registered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> advance == $past(
      tready || !tvalid
  ));
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  // lane s delivers exactly when segment s of the beat two unstalled cycles on starts a packet
  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    a_meta_beside_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> meta_valid[s] == (line_valid && line_sop[s]));
    a_start_carries_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tsop[s] |-> tmeta[s*MD_W+:MD_W] == '0 && tstatus[s*STATUS_W+:STATUS_W] == '0);
  end

  // the lanes only hand on in unstalled cycles, their output is held otherwise
  a_lane_held :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(lane_valid));

  // output buffer occupancy
  logic [1:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + 2'(push) - 2'(tvalid && tready);
    end
  end

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == 2'd2 |-> !push);
  a_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 2'd2);
  a_valid_means_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == (occupancy != 2'd0));
  a_push_only_unstalled :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> advance);

  // transmit stream stability
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tsop
  ) && $stable(
      teop
  ) && $stable(
      tcount
  ) && $stable(
      terr
  ) && $stable(
      tport
  ) && $stable(
      ttrunc
  ));
  a_side_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tmeta
  ) && $stable(
      tstatus
  ));

endmodule

bind rpe_egress rpe_egress_checker u_egress_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .line_valid(line_out.valid),
    .line_sop  (line_out.sop),
    .meta_valid(meta_valid_q),
    .lane_valid({lane_1.out.valid, lane_0.out.valid}),
    .push      (advance && line_out.valid),
    .tvalid    (m_axis_tvalid),
    .tready    (m_axis_tready),
    .tdata     (m_axis_tdata),
    .tsop      (m_axis_tsop),
    .teop      (m_axis_teop),
    .tcount    (m_axis_tcount),
    .terr      (m_axis_terr),
    .tport     (m_axis_tport),
    .ttrunc    (m_axis_ttrunc),
    .tmeta     (m_axis_tmeta),
    .tstatus   (m_axis_tstatus)
);
