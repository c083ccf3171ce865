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

  rpe_beat_if beat_if ();
  rpe_head_if head_if_0 ();
  rpe_head_if head_if_1 ();
  rpe_lane_out_if lane_out_0 ();
  rpe_lane_out_if lane_out_1 ();
  rpe_match_if match_if_0 ();
  rpe_match_if match_if_1 ();
  rpe_tbl_if tbl_if ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_report_if report_if_0 ();
  rpe_report_if report_if_1 ();

  rpe_ingress #(
      .SKID_DEPTH(SKID_DEPTH),
      .HOLD_WAIT (HOLD_WAIT)
  ) u_ingress (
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
      .head_0       (head_if_0.source),
      .head_1       (head_if_1.source),
      .prof         (prof_if.ingress),
      .epoch        (epoch_if.ingress),
      .admit        (admit),
      .rx_dropped   (rx_dropped),
      .rx_truncated (rx_truncated),
      .rx_stray     (rx_stray)
  );

  rpe_lane u_lane_0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .head   (head_if_0.sink),
      .match  (match_if_0.lane),
      .prof   (prof_if.lane),
      .out    (lane_out_0.source),
      .report (report_if_0.lane)
  );

  rpe_lane u_lane_1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .head   (head_if_1.sink),
      .match  (match_if_1.lane),
      .prof   (prof_if.lane),
      .out    (lane_out_1.source),
      .report (report_if_1.lane)
  );

  rpe_match_bank u_match_bank (
      .clk   (clk),
      .rst_n (rst_n),
      .tbl   (tbl_if.bank),
      .lane_0(match_if_0.bank),
      .lane_1(match_if_1.bank)
  );

  // a packet leaves the lanes in the unstalled cycle its metadata is handed on
  assign epoch_if.depart[0]       = lane_out_0.out.valid && advance;
  assign epoch_if.depart[1]       = lane_out_1.out.valid && advance;
  assign epoch_if.depart_epoch[0] = lane_out_0.out.status.epoch;
  assign epoch_if.depart_epoch[1] = lane_out_1.out.status.epoch;

  rpe_egress u_egress (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .beat_in       (beat_if.sink),
      .lane_0        (lane_out_0.sink),
      .lane_1        (lane_out_1.sink),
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
      .m_axis_tl4    (m_axis_tl4)
  );

  // start and end segments accepted by the receiver
  logic [SEGMENTS-1:0] tx_start;
  logic [SEGMENTS-1:0] tx_end;

  assign tx_start = (m_axis_tvalid && m_axis_tready) ? m_axis_tsop : '0;
  assign tx_end   = (m_axis_tvalid && m_axis_tready) ? m_axis_teop : '0;

  rpe_cfg #(
      .SKID_DEPTH(SKID_DEPTH)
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
      .advance       (advance),
      .report_0      (report_if_0.sink),
      .report_1      (report_if_1.sink),
      .tx_start      (tx_start),
      .tx_end        (tx_end),
      .tx_l4         (m_axis_tl4),
      .rx_dropped    (rx_dropped),
      .rx_truncated  (rx_truncated),
      .rx_stray      (rx_stray)
  );

endmodule
