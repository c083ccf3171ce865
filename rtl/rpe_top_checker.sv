module rpe_top_checker
  import rpe_pkg::*;
#(
    parameter int PASS_LATENCY   = LATENCY2,
    parameter int ADVANCE_COPIES = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      advance,
    input logic [ADVANCE_COPIES-1:0] advance_copy,

    // second pass mode
    input logic pass_write,
    input logic pass_enable,
    input logic pass_clear,

    // lane outputs and their reports, head lanes then the second-pass lanes
    input lane_out_t    [LANES+PASS_LANES-1:0] lane_out,
    input walk_report_t [LANES+PASS_LANES-1:0] lane_report,

    // admissions and the start beat entering the delay line
    input logic  [SEGMENTS-1:0] admit,
    /* verilator lint_off UNUSEDSIGNAL */
    // a packet is known by its port and the first bytes of its start segment
    input beat_t                admit_beat,

    // transmit port
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic [         BEAT_W-1:0] m_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       SEGMENTS-1:0] m_axis_tsop,
    input logic [SEGMENTS*PORT_W-1:0] m_axis_tport,

    // epochs
    input logic                register_epoch,
    input logic                admit_epoch,
    input logic [SEGMENTS-1:0] depart,
    input logic [SEGMENTS-1:0] depart_epoch,

    // table stores
    input logic       store,
    input logic       store_image_changed,
    input entry_tag_t store_old_tag,
    input entry_tag_t store_new_tag
);

  localparam int SEG_W = SEG_BYTES * 8;
  localparam int MARK_W = 32;
  localparam int INFLIGHT_W = 16;
  localparam int COUNT_W = $clog2(SEGMENTS + 1);
  localparam int LONGEST = (PASS_LATENCY > LATENCY) ? PASS_LATENCY : LATENCY;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [MARK_W-1:0] mark;
  } admission_t;

  // admissions by age in unstalled cycles
  admission_t [SEGMENTS-1:0][LONGEST:0] history;
  admission_t [SEGMENTS-1:0]            due;
  admission_t [SEGMENTS-1:0]            leaving;
  logic       [SEGMENTS-1:0]            served;
  logic                                 refused;
  logic                                 presented;
  logic       [SEGMENTS-1:0]            start_seen;
  logic       [SEGMENTS-1:0]            due_seen;

  // A mode write forgets the admissions that left under the old latency. The write itself clears
  // the history, at the edge that changes the mode, so the new latency never reads an admission
  // of the old one.
  always_ff @(posedge clk) begin
    if (!rst_n || pass_write) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        history[s] <= '0;
      end
    end else if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        history[s][0].valid <= admit[s];
        history[s][0].port  <= admit_beat.port[s];
        history[s][0].mark  <= admit_beat.data[s*SEG_W+:MARK_W];
        for (int age = 1; age <= LONGEST; age++) begin
          history[s][age] <= history[s][age-1];
        end
      end
    end
  end

  // an admission is due once exactly the latency of the mode in unstalled cycles has passed
  // since it, counting the current cycle when it is unstalled
  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      if (pass_enable) begin
        due[s]     = advance ? history[s][PASS_LATENCY-1] : history[s][PASS_LATENCY];
        leaving[s] = history[s][PASS_LATENCY];
      end else begin
        due[s]     = advance ? history[s][LATENCY-1] : history[s][LATENCY];
        leaving[s] = history[s][LATENCY];
      end
    end
  end

  // a beat is presented when it appears, not while it is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused <= 1'b0;
    end else begin
      refused <= m_axis_tvalid && !m_axis_tready;
    end
  end

  assign presented  = m_axis_tvalid && !refused;
  assign start_seen = presented ? m_axis_tsop : '0;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      due_seen[s] = start_seen[s] && due[s].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served <= '0;
    end else if (advance) begin
      served <= due_seen;
    end else begin
      served <= served | due_seen;
    end
  end

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    // latency
    a_start_at_latency :
    assert property (@(posedge clk) disable iff (!rst_n) start_seen[s] |-> due[s].valid);

    a_admission_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) advance && leaving[s].valid |-> served[s]);

    // order, loss and duplication
    a_start_is_due_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_seen[s] |->
        (m_axis_tport[s*PORT_W+:PORT_W] == due[s].port) &&
        (m_axis_tdata[s*SEG_W+:MARK_W] == due[s].mark));

    a_start_once :
    assert property (@(posedge clk) disable iff (!rst_n) start_seen[s] && !advance |-> !served[s]);
  end

  // packets in flight per epoch, counted here from admissions and departures
  logic [EPOCHS-1:0][INFLIGHT_W-1:0] inflight;
  logic [EPOCHS-1:0]                 in_use;

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    logic [COUNT_W-1:0] admits;
    logic [COUNT_W-1:0] departs;

    assign admits = (admit_epoch == 1'(e)) ? COUNT_W'($countones(admit)) : '0;
    assign departs = COUNT_W'($countones(depart & ~(depart_epoch ^ {SEGMENTS{1'(e)}})));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[e] <= '0;
      end else begin
        inflight[e] <= inflight[e] + INFLIGHT_W'(admits) - INFLIGHT_W'(departs);
      end
    end

    // an epoch is in use while it has packets in flight, admits or is about to admit
    assign in_use[e] = (inflight[e] != '0) || (admits != '0) || (admit_epoch == 1'(e)) ||
        (register_epoch == 1'(e));

    // an entry that an epoch in use can see never changes for that epoch
    a_epoch_entry_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        store && in_use[e] &&
        (store_old_tag.member[e] || store_old_tag.member_check[e] ||
         store_new_tag.member[e] || store_new_tag.member_check[e]) |->
        !store_image_changed &&
        (store_new_tag.member[e] == store_old_tag.member[e]) &&
        (store_new_tag.member_check[e] == store_old_tag.member_check[e]) &&
        (store_new_tag.parity == store_old_tag.parity));

    a_no_departure_without_admission :
    assert property (@(posedge clk) disable iff (!rst_n) inflight[e] != '1);

    a_mode_write_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n) pass_clear |-> inflight[e] == '0);
  end

  // the lane output delay keeps only the trail of a report, the rest repeats the lane output
  for (genvar lane = 0; lane < LANES + PASS_LANES; lane++) begin : g_lane
    a_report_repeats_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_report[lane].valid == lane_out[lane].valid) &&
        (!lane_out[lane].valid || (lane_report[lane].status == lane_out[lane].status)));

    a_no_result_in_mode_write :
    assert property (@(posedge clk) disable iff (!rst_n) pass_clear |-> !lane_out[lane].valid);
  end

  // every copy of the advance register equals it
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance_copy == {$bits(advance_copy){advance}});

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pass
    a_second_lane_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pass_enable |-> !lane_out[LANES+p].valid);
  end

endmodule

bind rpe_top rpe_top_checker #(
    .PASS_LATENCY  (PASS_LATENCY),
    .ADVANCE_COPIES(ADVANCE_COPIES)
) u_top_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .advance            (advance),
    .advance_copy       (advance_copy),
    .pass_write         (u_cfg.pass_write),
    .pass_enable        (pass_enable),
    .pass_clear         (pass_clear),
    .lane_out           (lane_result),
    .lane_report        (lane_walk),
    .admit              (admit),
    .admit_beat         (beat_if.beat),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tsop        (m_axis_tsop),
    .m_axis_tport       (m_axis_tport),
    .register_epoch     (u_cfg.active),
    .admit_epoch        (epoch_if.admit_epoch),
    .depart             (epoch_if.depart),
    .depart_epoch       (epoch_if.depart_epoch),
    .store              (u_cfg.u_table.store),
    .store_image_changed(u_cfg.u_table.old_image_q != u_cfg.u_table.new_image),
    .store_old_tag      (u_cfg.u_table.old_tag_q),
    .store_new_tag      (u_cfg.u_table.new_tag)
);
