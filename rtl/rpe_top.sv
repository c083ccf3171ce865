module rpe_top
  import rpe_pkg::*;
#(
    parameter int SKID_DEPTH = rpe_pkg::DEFAULT_SKID_DEPTH,
    parameter int HOLD_WAIT  = rpe_pkg::DEFAULT_HOLD_WAIT
) (
    input logic clk,
    input logic rst_n,

    // receive stream
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic [              BEAT_W-1:0] s_axis_tdata,
    input  logic [            SEGMENTS-1:0] s_axis_tsop,
    input  logic [            SEGMENTS-1:0] s_axis_teop,
    input  logic [SEGMENTS*SEG_COUNT_W-1:0] s_axis_tcount,
    input  logic [            SEGMENTS-1:0] s_axis_terr,
    input  logic [     SEGMENTS*PORT_W-1:0] s_axis_tport,

    // transmit stream
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic [              BEAT_W-1:0] m_axis_tdata,
    output logic [            SEGMENTS-1:0] m_axis_tsop,
    output logic [            SEGMENTS-1:0] m_axis_teop,
    output logic [SEGMENTS*SEG_COUNT_W-1:0] m_axis_tcount,
    output logic [            SEGMENTS-1:0] m_axis_terr,
    output logic [     SEGMENTS*PORT_W-1:0] m_axis_tport,
    output logic [            SEGMENTS-1:0] m_axis_ttrunc,
    output logic [       SEGMENTS*MD_W-1:0] m_axis_tmeta,
    output logic [   SEGMENTS*STATUS_W-1:0] m_axis_tstatus,
    output logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] m_axis_tl4,
    output logic [SEGMENTS*$bits(ip_length_result_e)-1:0] m_axis_tiplen,

    // register port
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq
);

  // testbench observation points
  logic                advance;
  logic [SEGMENTS-1:0] admit;

  logic [        31:0] rx_dropped;
  logic [        31:0] rx_truncated;
  logic [        31:0] rx_stray;

  // second pass
  localparam int PASS_LATENCY = pass_latency(HOLD_WAIT);
  localparam int LANE_DELAY = PASS_LATENCY - LATENCY;
  // the second-pass tail reads the head lane's result as its assembler starts
  localparam int PARTIAL_AT = LAT_TLV;
  localparam int TAP_DELAY = LANE_DELAY - (LAT_TLV + LAT_ASSEMBLE + LAT_HASH) + PARTIAL_AT;

  if (LAT_HEAD + LAT_WALK + pass_wait(HOLD_WAIT) < deep_bound(HOLD_WAIT)) begin : g_deep_check
    $error("rpe_top: the second pass would start before the deep bytes are captured");
  end

  logic pass_enable;
  logic pass_clear;
  logic ingress_empty;
  logic egress_empty;

  // copies of the advance register of rpe_egress, one per unit instance it enables. Each is kept
  // apart in synthesis, so that no copy drives the RAM macro pins of more than one unit, and each
  // equals advance in every cycle (rpe_top_checker)
  localparam int ADV_INGRESS = 0;
  localparam int ADV_CFG = 1;
  localparam int ADV_LANE = 2;
  localparam int ADV_DELAY = ADV_LANE + LANES;
  localparam int ADV_PASS = ADV_DELAY + LANES;
  localparam int ADV_HANDOVER = ADV_PASS + PASS_LANES;
  localparam int ADVANCE_COPIES = ADV_HANDOVER + PASS_LANES;

  logic [ADVANCE_COPIES-1:0] advance_copy;

  for (genvar c = 0; c < ADVANCE_COPIES; c++) begin : g_advance
    (* keep *) always_ff @(posedge clk) begin
      if (!rst_n) begin
        advance_copy[c] <= 1'b1;
      end else begin
        advance_copy[c] <= m_axis_tready || !m_axis_tvalid;
      end
    end
  end

  rpe_beat_if beat_if ();
  rpe_tbl_if tbl_if ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_match_if match_if[MATCH_LANES] ();

  // head lanes
  rpe_head_if head_if[LANES] ();
  rpe_lane_out_if head_out[LANES] ();
  rpe_report_if report_if[LANES] ();
  rpe_lane_out_if lane_out[LANES] ();
  rpe_report_if delayed_report[LANES] ();
  rpe_report_if packet_report[LANES] ();

  // second-pass lanes
  rpe_deep_if deep_if[PASS_LANES] ();
  rpe_head_if pass_head[PASS_LANES] ();
  rpe_lane_out_if pass_out[PASS_LANES] ();
  rpe_report_if pass_report[PASS_LANES] ();

  slot_t     [LANES-1:0] pass_slot;
  lane_out_t [LANES-1:0] tap;

  // lane outputs and reports for rpe_top_checker, head lanes first
  /* verilator lint_off UNUSEDSIGNAL */
  lane_out_t    [LANES+PASS_LANES-1:0] lane_result;
  walk_report_t [LANES+PASS_LANES-1:0] lane_walk;
  /* verilator lint_on UNUSEDSIGNAL */

  rpe_ingress #(
      .SKID_DEPTH(SKID_DEPTH),
      .HOLD_WAIT (HOLD_WAIT)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance_copy[ADV_INGRESS]),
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
      .empty        (ingress_empty),
      .rx_dropped   (rx_dropped),
      .rx_truncated (rx_truncated),
      .rx_stray     (rx_stray)
  );

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    rpe_lane #(
        .PASS(0),
        .LANE(i % 2)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance_copy[ADV_LANE+i]),
        .pass_enable(pass_enable),
        .head       (head_if[i].sink),
        .resume_slot('0),
        .partial    ('0),
        .match      (match_if[i].lane),
        .prof       (prof_if.lane),
        .out        (head_out[i].source),
        .report     (report_if[i].lane),
        .pass_slot  (pass_slot[i])
    );

    // outputs wait for the second pass of the same packets
    rpe_lane_delay #(
        .DELAY    (LANE_DELAY),
        .TAP_DELAY(TAP_DELAY)
    ) u_lane_delay (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance_copy[ADV_DELAY+i]),
        .pass_enable(pass_enable),
        .pass_clear (pass_clear),
        .lane_in    (head_out[i].sink),
        .report_in  (report_if[i].sink),
        .lane_out   (lane_out[i].source),
        .report_out (delayed_report[i].lane),
        .tap        (tap[i])
    );

    // a packet leaves the lanes in the unstalled cycle its metadata is handed on
    assign epoch_if.depart[i] = lane_out[i].out.valid && advance;
    assign epoch_if.depart_epoch[i] = lane_out[i].out.status.epoch;

    assign lane_result[i] = head_out[i].out;
    assign lane_walk[i] = report_if[i].report;
  end

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pass
    slot_t     resume_slot;
    lane_out_t partial;
    /* verilator lint_off UNUSEDSIGNAL */
    // a second-pass lane hands over nothing, and the handover's own busy flag is covered by the
    // in-flight counts of the epochs
    slot_t     spare_slot;
    logic      handover_busy;
    /* verilator lint_on UNUSEDSIGNAL */

    // handover of head lanes 2p and 2p+1
    rpe_pass_handover #(
        .HOLD_WAIT(HOLD_WAIT)
    ) u_handover (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance_copy[ADV_HANDOVER+p]),
        .lane_0_slot(pass_slot[2*p]),
        .lane_1_slot(pass_slot[2*p+1]),
        .deep       (deep_if[p].handover),
        .resume     (resume_slot),
        .busy       (handover_busy)
    );

    // only one tap of the pair can hold a handed-over packet, and when neither does the lane
    // drops its result whichever tap it gets
    assign partial = (tap[2*p+1].valid && tap[2*p+1].status.resumed) ? tap[2*p+1] : tap[2*p];
    assign pass_head[p].head = '0;

    rpe_lane #(
        .PASS(1),
        .LANE(0)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance_copy[ADV_PASS+p]),
        .pass_enable(pass_enable),
        .head       (pass_head[p].sink),
        .resume_slot(resume_slot),
        .partial    (partial),
        .match      (match_if[LANES+p].lane),
        .prof       (prof_if.lane),
        .out        (pass_out[p].source),
        .report     (pass_report[p].lane),
        .pass_slot  (spare_slot)
    );

    assign lane_result[LANES+p] = pass_out[p].out;
    assign lane_walk[LANES+p] = pass_report[p].report;
  end

  rpe_match_bank u_match_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl_if.bank),
      .lane (match_if)
  );

  rpe_egress #(
      .PASS_LATENCY(PASS_LATENCY)
  ) u_egress (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .pass_enable   (pass_enable),
      .pass_clear    (pass_clear),
      .empty         (egress_empty),
      .beat_in       (beat_if.sink),
      .lane          (lane_out),
      .pass_lane     (pass_out),
      .report        (delayed_report),
      .pass_report   (pass_report),
      .packet_report (packet_report),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tsop   (m_axis_tsop),
      .m_axis_teop   (m_axis_teop),
      .m_axis_tcount (m_axis_tcount),
      .m_axis_terr   (m_axis_terr),
      .m_axis_tport  (m_axis_tport),
      .m_axis_ttrunc (m_axis_ttrunc),
      .m_axis_tmeta  (m_axis_tmeta),
      .m_axis_tstatus(m_axis_tstatus),
      .m_axis_tl4    (m_axis_tl4),
      .m_axis_tiplen (m_axis_tiplen)
  );

  // start and end segments accepted by the receiver
  logic [SEGMENTS-1:0] tx_start;
  logic [SEGMENTS-1:0] tx_end;

  assign tx_start = (m_axis_tvalid && m_axis_tready) ? m_axis_tsop : '0;
  assign tx_end   = (m_axis_tvalid && m_axis_tready) ? m_axis_teop : '0;

  rpe_cfg #(
      .SKID_DEPTH  (SKID_DEPTH),
      .PASS_LATENCY(PASS_LATENCY)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .tbl           (tbl_if.cfg),
      .prof          (prof_if.cfg),
      .epoch         (epoch_if.cfg),
      .advance       (advance_copy[ADV_CFG]),
      .report        (packet_report),
      .tx_start      (tx_start),
      .tx_end        (tx_end),
      .tx_l4         (m_axis_tl4),
      .tx_ip_length  (m_axis_tiplen),
      .rx_dropped    (rx_dropped),
      .rx_truncated  (rx_truncated),
      .rx_stray      (rx_stray),
      .datapath_empty(ingress_empty && egress_empty),
      .pass_enable   (pass_enable),
      .pass_clear    (pass_clear)
  );

endmodule
