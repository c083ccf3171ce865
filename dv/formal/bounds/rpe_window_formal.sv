module rpe_window_formal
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

  rpe_beat_if  beat_if ();
  rpe_head_if  head_if  [LANES] ();
  rpe_prof_if  prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_deep_if  deep_if  [PASS_LANES] ();

  logic                s_axis_tready;
  logic [SEGMENTS-1:0] admit;
  logic                empty;
  logic [        31:0] rx_dropped;
  logic [        31:0] rx_truncated;
  logic [        31:0] rx_stray;

  assign prof_if.root     = root_prof;
  assign epoch_if.active  = epoch_active;

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_deep
    assign deep_if[p].read  = deep_read[p];
    assign deep_if[p].index = deep_index[p];
  end

  head_t head[LANES];

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    assign head[s] = head_if[s].head;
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

  // set by the first advance after reset, when the read registers of the capture first load
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (advance) begin
      loaded <= 1'b1;
    end
  end

  // every stored segment count is at most a segment, so a window built from one or two
  // segments is at most the window
  always_comb begin
    if (started) begin
      for (int e = 0; e < DEFAULT_SKID_DEPTH; e++) begin
        for (int s = 0; s < SEGMENTS; s++) begin
          assert (dut.u_fifo.count_q[e][s] <= SEG_COUNT_W'(SEG_BYTES));
        end
      end

      if (dut.u_capture.p1_pop) assert (loaded);
      for (int s = 0; s < SEGMENTS; s++) begin
        if (loaded) assert (dut.u_capture.p1_count[s] <= SEG_COUNT_W'(SEG_BYTES));
        if (dut.u_capture.p2_valid[s]) begin
          assert (loaded);
          assert (dut.u_capture.p2_len[s] <= WIN_LEN_W'(WINDOW_BYTES));
        end
      end

      // the bound the lane entry relies on
      for (int s = 0; s < LANES; s++) begin
        if (head[s].valid) assert (head[s].win_len <= WIN_LEN_W'(WINDOW_BYTES));
      end
    end
  end

endmodule
