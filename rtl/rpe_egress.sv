module rpe_egress
  import rpe_pkg::*;
#(
    parameter int PASS_LATENCY = LATENCY2
) (
    input  logic clk,
    input  logic rst_n,
    output logic advance,

    // second pass mode
    input  logic pass_enable,
    input  logic pass_clear,
    output logic empty,

    rpe_beat_if.sink     beat_in,
    rpe_lane_out_if.sink lane     [     LANES],
    rpe_lane_out_if.sink pass_lane[PASS_LANES],

    // walk reports of the head lanes and the second-pass lanes, and the report of each packet
    rpe_report_if.sink report       [     LANES],
    rpe_report_if.sink pass_report  [PASS_LANES],
    rpe_report_if.lane packet_report[     LANES],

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
    output logic [SEGMENTS*$bits(ip_length_result_e)-1:0] m_axis_tiplen
);

  // the delay line ends one cycle after the lanes deliver, the output buffer adds one
  localparam int LINE_DELAY = LAT_HEAD + LAT_LANE + 1;
  localparam int LINE_DELAY_PASS = PASS_LATENCY - 1;
  localparam int LINE_LONGEST = (LINE_DELAY_PASS > LINE_DELAY) ? LINE_DELAY_PASS : LINE_DELAY;
  localparam int LINE_DEPTH = 1 << $clog2(LINE_LONGEST);

  if (LINE_DELAY + 1 != LATENCY || PASS_LATENCY < LATENCY) begin : g_latency_check
    $error("rpe_egress: delay line does not match the latency budget");
  end

  // advance enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b1;
    end else begin
      advance <= m_axis_tready || !m_axis_tvalid;
    end
  end

  // payload delay line
  beat_t                                  line_out;
  logic                                   ahead_valid;
  logic  [SEGMENTS-1:0]                   ahead_sop;
  logic  [SEGMENTS-1:0]                   ahead_eop;
  logic  [SEGMENTS-1:0][SEG_COUNT_W-1:0]  ahead_count;
  logic  [SEGMENTS-1:0][     CSUM_W-1:0]  ahead_sum;

  logic line_empty;

  rpe_delay_line #(
      .DELAY     (LINE_DELAY),
      .DELAY_PASS(LINE_DELAY_PASS),
      .DEPTH     (LINE_DEPTH)
  ) u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .advance_next(m_axis_tready || !m_axis_tvalid),
      .pass_enable(pass_enable),
      .pass_clear (pass_clear),
      .beat_in    (beat_in.beat),
      .beat_out   (line_out),
      .ahead_valid(ahead_valid),
      .ahead_sop  (ahead_sop),
      .ahead_eop  (ahead_eop),
      .ahead_count(ahead_count),
      .ahead_sum  (ahead_sum),
      .empty      (line_empty)
  );

  // lane outputs, one register to meet the delay line output
  lane_out_t    [SEGMENTS-1:0]               lane_out;
  walk_report_t [SEGMENTS-1:0]               packet_walk;
  logic         [SEGMENTS-1:0]               meta_valid_q;
  logic         [SEGMENTS-1:0][    MD_W-1:0] meta_q;
  logic         [SEGMENTS-1:0][STATUS_W-1:0] status_q;
  logic         [SEGMENTS-1:0][    MD_W-1:0] meta;
  logic         [SEGMENTS-1:0][STATUS_W-1:0] status;

  // a resumed packet takes the result of its pair's second-pass lane in place of its head lane's
  lane_out_t    [     LANES-1:0] head_out;
  walk_report_t [     LANES-1:0] head_report;
  lane_out_t    [PASS_LANES-1:0] pass_out;
  walk_report_t [PASS_LANES-1:0] pass_walk;
  logic         [  SEGMENTS-1:0] resumed;

  if (LANES != SEGMENTS || 2 * PASS_LANES != SEGMENTS) begin : g_lane_check
    $error("rpe_egress: one head lane per segment and one second-pass lane per pair");
  end

  for (genvar i = 0; i < LANES; i++) begin : g_head
    assign head_out[i]             = lane[i].out;
    assign head_report[i]          = report[i].report;
    assign packet_report[i].report = packet_walk[i];
  end

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pass
    assign pass_out[p]  = pass_lane[p].out;
    assign pass_walk[p] = pass_report[p].report;
  end

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      resumed[s]     = pass_enable && head_out[s].valid && head_out[s].status.resumed;
      lane_out[s]    = head_out[s];
      packet_walk[s] = head_report[s];
      if (resumed[s]) begin
        lane_out[s].md            = pass_out[s/2].md;
        lane_out[s].status        = pass_out[s/2].status;
        lane_out[s].l4            = pass_out[s/2].l4;
        lane_out[s].ip_length     = pass_out[s/2].ip_length;
        packet_walk[s].status     = pass_walk[s/2].status;
        packet_walk[s].node_valid = pass_walk[s/2].node_valid;
        packet_walk[s].node_trail = pass_walk[s/2].node_trail;
        packet_walk[s].par        = pass_walk[s/2].par;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pass_clear) begin
      meta_valid_q <= '0;
    end else if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        meta_valid_q[s] <= lane_out[s].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        meta_q[s]   <= lane_out[s].md;
        status_q[s] <= lane_out[s].status;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      if (line_out.valid && line_out.sop[s] && meta_valid_q[s]) begin
        meta[s]   = meta_q[s];
        status[s] = status_q[s];
      end else begin
        meta[s]   = '0;
        status[s] = '0;
      end
    end
  end

  // L4 checks and the outer ip length, finished at each end segment
  logic              [SEGMENTS-1:0]                lane_valid;
  logic              [SEGMENTS-1:0]                lane_gap;
  l4_part_t          [SEGMENTS-1:0][L4_CHECKS-1:0] lane_l4;
  ip_length_part_t   [SEGMENTS-1:0]                lane_ip_length;
  l4_result_e        [SEGMENTS-1:0][L4_CHECKS-1:0] l4;
  ip_length_result_e [SEGMENTS-1:0]                ip_length;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      lane_valid[s]     = lane_out[s].valid;
      lane_gap[s]       = lane_out[s].status.gap;
      lane_l4[s]        = lane_out[s].l4;
      lane_ip_length[s] = lane_out[s].ip_length;
    end
  end

  rpe_csum_check u_csum (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .clear         (pass_clear),
      .ahead_valid   (ahead_valid),
      .ahead_sop     (ahead_sop),
      .ahead_eop     (ahead_eop),
      .ahead_count   (ahead_count),
      .ahead_sum     (ahead_sum),
      .lane_valid    (lane_valid),
      .lane_gap      (lane_gap),
      .lane_l4       (lane_l4),
      .lane_ip_length(lane_ip_length),
      .line_data     (line_out.data),
      .line_mac_err  (line_out.mac_err),
      .line_trunc    (line_out.trunc),
      .result        (l4),
      .ip_length     (ip_length)
  );

  // output buffer
  /* verilator lint_off UNUSEDSIGNAL */
  // the head's valid bit is the buffer's own out_valid
  beat_t                              out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [SEGMENTS-1:0][    MD_W-1:0] out_meta;
  logic  [SEGMENTS-1:0][STATUS_W-1:0] out_status;
  l4_result_e [SEGMENTS-1:0][L4_CHECKS-1:0] out_l4;
  ip_length_result_e [SEGMENTS-1:0] out_ip_length;

  rpe_out_buffer u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (advance && line_out.valid),
      .push_beat     (line_out),
      .push_meta     (meta),
      .push_status   (status),
      .push_l4       (l4),
      .push_ip_length(ip_length),
      .out_valid     (m_axis_tvalid),
      .out_ready     (m_axis_tready),
      .out_beat      (out_beat),
      .out_meta      (out_meta),
      .out_status    (out_status),
      .out_l4        (out_l4),
      .out_ip_length (out_ip_length)
  );

  // nothing between the skid FIFO read side and the transmit port
  assign empty = line_empty && !m_axis_tvalid;

  assign m_axis_tdata   = out_beat.data;
  assign m_axis_tsop    = out_beat.sop;
  assign m_axis_teop    = out_beat.eop;
  assign m_axis_tcount  = out_beat.count;
  assign m_axis_terr    = out_beat.mac_err;
  assign m_axis_tport   = out_beat.port;
  assign m_axis_ttrunc  = out_beat.trunc;
  assign m_axis_tmeta   = out_meta;
  assign m_axis_tstatus = out_status;
  assign m_axis_tl4     = out_l4;
  assign m_axis_tiplen  = out_ip_length;

endmodule
