module rpe_frame_formal
  import rpe_pkg::*;
(
    input logic clk,

    // receive framing, free
    input logic                in_valid,
    input logic [SEGMENTS-1:0] in_sop,
    input logic [SEGMENTS-1:0] in_eop,

    // transmit ready, free
    input logic out_ready,

    // latency: the admission to follow and its segment
    input logic watch_pick,
    input logic watch_segment
);

  localparam int SEG_W = SEG_BYTES * 8;
  localparam int TAG_W = 8;
  localparam int SKID_DEPTH = 4;
  localparam int HOLD_WAIT = 4;
`ifdef RPE_PROVE_PASS
  localparam int EXPECTED = pass_latency(HOLD_WAIT);
`else
  localparam int EXPECTED = LATENCY;
`endif
  localparam int COUNT_W = $clog2(EXPECTED + 2);

  // reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // each start segment carries its arrival number in its first byte
  logic [   TAG_W-1:0] in_next;
  logic [  BEAT_W-1:0] in_data;
  logic [SEGMENTS-1:0] in_start;
  logic                s_axis_tready;

  assign in_start = (in_valid && s_axis_tready) ? in_sop : '0;

  always_comb begin
    in_data = '0;
    in_data[TAG_W-1:0] = in_next;
    in_data[SEG_W+:TAG_W] = in_next + TAG_W'(in_sop[0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_next <= '0;
    end else begin
      in_next <= in_next + TAG_W'(in_start[0]) + TAG_W'(in_start[1]);
    end
  end

  // design
  logic                            m_axis_tvalid;
  logic [              BEAT_W-1:0] m_axis_tdata;
  logic [            SEGMENTS-1:0] m_axis_tsop;
  logic [            SEGMENTS-1:0] m_axis_teop;
  logic [SEGMENTS*SEG_COUNT_W-1:0] m_axis_tcount;
  logic [            SEGMENTS-1:0] m_axis_terr;
  logic [     SEGMENTS*PORT_W-1:0] m_axis_tport;
  logic [            SEGMENTS-1:0] m_axis_ttrunc;
  logic [       SEGMENTS*MD_W-1:0] m_axis_tmeta;
  logic [   SEGMENTS*STATUS_W-1:0] m_axis_tstatus;
  logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] m_axis_tl4;
  logic                            s_axil_awready;
  logic                            s_axil_wready;
  logic                            s_axil_bvalid;
  logic [                     1:0] s_axil_bresp;
  logic                            s_axil_arready;
  logic                            s_axil_rvalid;
  logic [                    31:0] s_axil_rdata;
  logic [                     1:0] s_axil_rresp;
  logic                            irq;

  // second pass on through one PASS_CTRL write before the first beat, or off for the whole trace
  logic mode_address;
  logic mode_data;
  logic mode_write;
  logic mode_set;

`ifdef RPE_PROVE_PASS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_address <= 1'b1;
      mode_data    <= 1'b1;
      mode_write   <= 1'b1;
    end else begin
      if (s_axil_awready) begin
        mode_address <= 1'b0;
      end
      if (s_axil_wready) begin
        mode_data <= 1'b0;
      end
      if (s_axil_bvalid) begin
        mode_write <= 1'b0;
      end
    end
  end

  assign mode_set = dut.u_cfg.pass_enable;

  // the write is taken on the idle block, and traffic starts once the mode is on
  assume property (@(posedge clk) !started || mode_write || mode_set);
  assume property (@(posedge clk) !started || mode_set || !in_valid);
`else
  assign mode_address = 1'b0;
  assign mode_data    = 1'b0;
  assign mode_write   = 1'b0;
  assign mode_set     = 1'b0;
`endif

  rpe_top #(
      .SKID_DEPTH(SKID_DEPTH),
      .HOLD_WAIT (HOLD_WAIT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (in_valid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (in_data),
      .s_axis_tsop   (in_sop),
      .s_axis_teop   (in_eop),
      .s_axis_tcount ('0),
      .s_axis_terr   ('0),
      .s_axis_tport  ('0),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (out_ready),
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
      .s_axil_awvalid(mode_address),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (REG_PASS_CTRL),
      .s_axil_wvalid (mode_data),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (32'd1),
      .s_axil_wstrb  ('1),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b1),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ('0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b1),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  // start segments leaving, and their numbers
  logic [SEGMENTS-1:0]            out_start;
  logic [SEGMENTS-1:0][TAG_W-1:0] out_tag;
  logic [   TAG_W-1:0]            out_next;

  assign out_start  = (m_axis_tvalid && out_ready) ? m_axis_tsop : '0;
  assign out_tag[0] = m_axis_tdata[TAG_W-1:0];
  assign out_tag[1] = m_axis_tdata[SEG_W+:TAG_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_next <= '0;
    end else begin
      out_next <= out_next + TAG_W'(out_start[0]) + TAG_W'(out_start[1]);
    end
  end

`ifdef RPE_PROVE_ORDER
  // rule 3 drops whole packets by specification, so those traces are left out
  assume property (@(posedge clk) !started || (dut.rx_dropped == '0));

  // every start leaves as the next arrival, so none is lost, repeated or reordered
  assert property (@(posedge clk) !started || !out_start[0] || (out_tag[0] == out_next));
  assert property (@(posedge clk) !started || !out_start[1] ||
                   (out_tag[1] == out_next + TAG_W'(out_start[0])));

  // nothing leaves that has not arrived
  assert property (@(posedge clk) !started || !out_start[0] || (out_next != in_next));
`endif

`ifdef RPE_PROVE_LATENCY
  // one admission is followed, picked freely
  logic               watching;
  logic               watch_lane;
  logic               presented;
  logic [  TAG_W-1:0] watch_tag;
  logic [COUNT_W-1:0] unstalled;
  logic [COUNT_W-1:0] unstalled_now;
  logic               watch_start;
  logic               watch_seen;
  logic               watch_tag_out;

  logic [SEGMENTS-1:0] entry_start;

  // an admission is its start beat entering the delay line
  assign entry_start = (dut.advance && dut.beat_if.beat.valid) ? dut.beat_if.beat.sop : '0;

`ifdef RPE_PROVE_ENTRY
  // the beats entering the delay line are free, and the first bit of a segment marks the followed
  // start in place of its arrival number
  assign watch_start = watch_pick && !watching && entry_start[watch_segment];
  assign watch_tag_out = watch_lane ? m_axis_tdata[SEG_W] : m_axis_tdata[0];

  assume property (@(posedge clk) !started || mode_set || !dut.beat_if.beat.valid);
  assume property (@(posedge clk) !started || !dut.beat_if.beat.valid ||
                   (dut.beat_if.beat.data[0] == (watch_start && !watch_segment)));
  assume property (@(posedge clk) !started || !dut.beat_if.beat.valid ||
                   (dut.beat_if.beat.data[SEG_W] == (watch_start && watch_segment)));
`else
  assign watch_start = watch_pick && !watching && dut.admit[watch_segment];
  assign watch_tag_out = watch_lane ? (out_tag[1] == watch_tag) : (out_tag[0] == watch_tag);

  assert property (@(posedge clk) !started || (dut.admit == entry_start));
`endif

  assign unstalled_now = unstalled + COUNT_W'(dut.advance && watching);
  assign watch_seen = watching && !presented && m_axis_tvalid && m_axis_tsop[watch_lane] &&
      watch_tag_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching   <= 1'b0;
      watch_lane <= 1'b0;
      presented  <= 1'b0;
      unstalled  <= '0;
      watch_tag  <= '0;
    end else begin
      if (watch_start) begin
        watching <= 1'b1;
        watch_lane <= watch_segment;
        watch_tag  <= watch_segment ? dut.beat_if.beat.data[SEG_W+:TAG_W] :
            dut.beat_if.beat.data[TAG_W-1:0];
      end
      if (watching && (unstalled_now <= COUNT_W'(EXPECTED + 1))) begin
        unstalled <= unstalled_now;
      end
      if (watch_seen) begin
        presented <= 1'b1;
      end
    end
  end

  // the start beat is first presented exactly EXPECTED unstalled cycles after its admission
  assert property (@(posedge clk) !started || !watch_seen || (unstalled_now == COUNT_W'(EXPECTED)));
  assert property (@(posedge clk) !started || !watching || presented ||
                   (unstalled_now <= COUNT_W'(EXPECTED)));
`endif

endmodule
