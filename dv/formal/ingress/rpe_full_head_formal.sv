module rpe_full_head_formal
  import rpe_pkg::*;
(
    input logic clk,
    input logic reset_in,
    input logic advance,

    // receive stream, free
    input logic                            s_axis_tvalid,
    input logic [              BEAT_W-1:0] s_axis_tdata,
    input logic [            SEGMENTS-1:0] s_axis_tsop,
    input logic [            SEGMENTS-1:0] s_axis_teop,
    input logic [SEGMENTS*SEG_COUNT_W-1:0] s_axis_tcount,
    input logic [            SEGMENTS-1:0] s_axis_terr,
    input logic [     SEGMENTS*PORT_W-1:0] s_axis_tport,

    // tables, epoch and deep reads, free
    input root_store_t [     ROOTS-1:0] root_prof,
    input logic                         epoch_active,
    input logic        [PASS_LANES-1:0]                 deep_read,
    input logic        [PASS_LANES-1:0][DEEP_IDX_W-1:0] deep_index
);

  // reset in the first cycle, free afterwards
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_in;

  rpe_beat_if beat_if ();
  rpe_head_if head_if [LANES] ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_deep_if deep_if [PASS_LANES] ();

  logic                s_axis_tready;
  logic [SEGMENTS-1:0] admit;
  logic                empty;
  logic [        31:0] rx_dropped;
  logic [        31:0] rx_truncated;
  logic [        31:0] rx_stray;

  assign prof_if.root    = root_prof;
  assign epoch_if.active = epoch_active;

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_deep
    assign deep_if[p].read  = deep_read[p];
    assign deep_if[p].index = deep_index[p];
  end

  logic [LANES-1:0] head_valid;
  logic [LANES-1:0] head_full;

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    assign head_valid[s] = head_if[s].head.valid;
    assign head_full[s]  = head_if[s].head.full;
  end

  rpe_ingress dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tsop  (s_axis_tsop),
      .s_axis_teop  (s_axis_teop),
      .s_axis_tcount(s_axis_tcount),
      .s_axis_terr  (s_axis_terr),
      .s_axis_tport (s_axis_tport),
      .beat_out     (beat_if.source),
      .head         (head_if),
      .prof         (prof_if.ingress),
      .epoch        (epoch_if.ingress),
      .deep         (deep_if),
      .admit        (admit),
      .empty        (empty),
      .rx_dropped   (rx_dropped),
      .rx_truncated (rx_truncated),
      .rx_stray     (rx_stray)
  );

  localparam logic [SEGMENTS-1:0] FIRST_AND_LAST = SEGMENTS'(1) | (SEGMENTS'(1) << (SEGMENTS - 1));

  // a beat that starts a packet in both segments of a pair ends the first in its own segment, from
  // the fifo entry through the read and lookup registers to the heads
  always_comb begin
    if (started) begin
      for (int p = 0; p < PASS_LANES; p++) begin
        for (int e = 0; e < DEFAULT_SKID_DEPTH; e++) begin
          if (dut.u_fifo.sop_q[e][2*p+:2] == 2'b11) assert (dut.u_fifo.eop_q[e][2*p]);
        end

        if (dut.u_capture.p1_pop && (dut.u_capture.p1_sop[2*p+:2] == 2'b11)) begin
          assert (dut.u_capture.p1_eop[2*p]);
        end
        if (dut.u_capture.p2_valid[2*p+:2] == 2'b11) assert (dut.u_capture.p2_end[2*p]);
        if (head_valid[2*p] && head_valid[2*p+1]) assert (!head_full[2*p]);

        // at most one head of a pair extends past its window in a cycle
        assert (!(head_valid[2*p] && head_full[2*p] && head_valid[2*p+1] && head_full[2*p+1]));
      end

      // a start past its window also ends no packet in the next two segments
      for (int i = 0; i < SEGMENTS; i++) begin
        for (int j = i + 1; j < SEGMENTS; j++) begin
          for (int e = 0; e < DEFAULT_SKID_DEPTH; e++) begin
            if (dut.u_fifo.sop_q[e][i] && dut.u_fifo.sop_q[e][j]) begin
              assert ((dut.u_fifo.eop_q[e] & SEGMENTS'((1 << j) - (1 << i))) != '0);
            end
          end

          if (dut.u_capture.p1_pop && dut.u_capture.p1_sop[i] && dut.u_capture.p1_sop[j]) begin
            assert ((dut.u_capture.p1_eop & SEGMENTS'((1 << j) - (1 << i))) != '0);
          end
          if ((j <= i + 2) && dut.u_capture.p2_valid[i] && dut.u_capture.p2_valid[j]) begin
            assert (dut.u_capture.p2_end[i]);
          end
          if ((j <= i + 2) && head_valid[i] && head_valid[j]) assert (!head_full[i]);
        end
      end

      // and two in one beat only in the first and the last segment
      assert (($countones(head_valid & head_full) <= 1)
          || ((SEGMENTS > 2) && ((head_valid & head_full) == FIRST_AND_LAST)));
    end
  end

endmodule
