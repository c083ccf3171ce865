module tb_egress;
  import rpe_pkg::*;

  // timing from the package, and the second pass latency of the specification at full size
  localparam int LATENCY_OFF = LATENCY;
  localparam int LATENCY_ON = 90;
  localparam longint WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  rpe_beat_if beat_if ();
  rpe_lane_out_if lane[LANES] ();
  rpe_lane_out_if pass_lane[PASS_LANES] ();
  rpe_report_if report[LANES] ();
  rpe_report_if pass_report[PASS_LANES] ();
  rpe_report_if packet_report[LANES] ();

  // what the lanes present, and the report of each packet as the block gives it
  lane_out_t    lane_drive        [     LANES];
  lane_out_t    pass_drive        [PASS_LANES];
  walk_report_t report_drive      [     LANES];
  walk_report_t pass_report_drive [PASS_LANES];
  walk_report_t packet_report_seen[     LANES];

  for (genvar i = 0; i < LANES; i++) begin : g_head
    assign lane[i].out           = lane_drive[i];
    assign report[i].report      = report_drive[i];
    assign packet_report_seen[i] = packet_report[i].report;
  end

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pass
    assign pass_lane[p].out     = pass_drive[p];
    assign pass_report[p].report = pass_report_drive[p];
  end

  // second pass mode, changed only while the block is empty, as the registers allow
  logic pass_enable = 1'b0;
  logic pass_clear = 1'b0;
  logic empty;
  int   latency_expected = LATENCY_OFF;
  int   lane_delay = LATENCY_OFF - LAT_EGRESS;
  int   resumed_percent = 0;
  int   resumed_seen = 0;

  logic                            advance;
  logic                            tvalid;
  logic                            tready = 1'b0;
  logic [              BEAT_W-1:0] tdata;
  logic [            SEGMENTS-1:0] tsop;
  logic [            SEGMENTS-1:0] teop;
  logic [SEGMENTS*SEG_COUNT_W-1:0] tcount;
  logic [            SEGMENTS-1:0] terr;
  logic [     SEGMENTS*PORT_W-1:0] tport;
  logic [            SEGMENTS-1:0] ttrunc;
  logic [       SEGMENTS*MD_W-1:0] tmeta;
  logic [   SEGMENTS*STATUS_W-1:0] tstatus;
  logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] tl4;
  logic [                      SEGMENTS*2-1:0] tiplen;

  rpe_egress #(
      .PASS_LATENCY(LATENCY_ON)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .pass_enable   (pass_enable),
      .pass_clear    (pass_clear),
      .empty         (empty),
      .beat_in       (beat_if.sink),
      .lane          (lane),
      .pass_lane     (pass_lane),
      .report        (report),
      .pass_report   (pass_report),
      .packet_report (packet_report),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tdata  (tdata),
      .m_axis_tsop   (tsop),
      .m_axis_teop   (teop),
      .m_axis_tcount (tcount),
      .m_axis_terr   (terr),
      .m_axis_tport  (tport),
      .m_axis_ttrunc (ttrunc),
      .m_axis_tmeta  (tmeta),
      .m_axis_tstatus(tstatus),
      .m_axis_tl4    (tl4),
      .m_axis_tiplen (tiplen)
  );

  int errors = 0;
  string first_error = "";

  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors < 20) $display("[%0d] error: %s", cycle, what);
  endfunction

  // one expected transmit beat
  typedef struct {
    beat_t                             beat;
    logic [SEGMENTS-1:0][MD_W-1:0]     meta;
    logic [SEGMENTS-1:0][STATUS_W-1:0] status;
    logic [SEGMENTS*2-1:0]             iplen;
    longint                            entered;
  } expect_t;

  expect_t   expected               [  $];
  lane_out_t history               [128][LANES];
  lane_out_t pass_history          [128][PASS_LANES];
  trail_t    trail_history         [128][LANES + PASS_LANES];
  longint    unstalled = 0;
  logic      head_seen = 1'b0;
  int        sent = 0;
  int        received = 0;
  int        valid_percent = 70;
  int        ready_mode = 0;
  logic      waits_for_valid = 1'b0;

  function automatic logic [BEAT_W-1:0] random_data();
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < BEAT_W / 32; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  function automatic logic [MD_W-1:0] random_meta();
    logic [MD_W-1:0] data;
    for (int w = 0; w < MD_W / 32; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  // framing of the beats entered so far, which keeps one packet open at most
  logic packet_open = 1'b0;
  logic closing = 1'b0;

  // one whole-packet beat in the next unstalled cycle, whatever valid_percent says
  logic force_beat = 1'b0;

  // outer ip end of the open packet and its segments so far, for the length at its end
  ip_length_part_t open_outer = '0;
  int              open_segments = 0;
  int              seen_iplen[4] = '{0, 0, 0, 0};
  int              seen_iplen_resumed = 0;
  int              seen_iplen_two_ends = 0;
  int              seen_iplen_every_end = 0;
  int              seen_iplen_position[SEGMENTS];
  int              seen_resumed_pairs = 0;

  // every segment starts and ends a packet, for beats with an end in each segment
  logic            short_packets = 1'b0;

  // a pending outer ip end near the lengths this framing makes, now and then anywhere
  function automatic ip_length_part_t random_outer();
    ip_length_part_t part;
    part.pending = ($urandom_range(0, 2) != 0);
    part.ip_end  = ($urandom_range(0, 7) == 0) ? IP_END_W'($urandom()) :
        IP_END_W'($urandom_range(0, 5 * SEG_BYTES));
    return part;
  endfunction

  // the result at an end segment as the interface document defines it: none without a pending
  // check, unverified when the block truncated the packet, bad when the ip end passes the packet
  // length n (a count of 0 or above 128 means a full segment), good otherwise
  function automatic logic [1:0] iplen_result(ip_length_part_t part, int segments,
                                              logic [SEG_COUNT_W-1:0] count, logic trunc);
    int length;
    length = (segments - 1) * SEG_BYTES +
        ((count == 0 || int'(count) > SEG_BYTES) ? SEG_BYTES : int'(count));
    if (!part.pending) return 2'd0;
    if (trunc) return 2'd3;
    if (int'(part.ip_end) > length) return 2'd2;
    return 2'd1;
  endfunction

  function automatic beat_t random_beat(logic valid);
    beat_t beat;
    beat.valid   = valid;
    beat.data    = random_data();
    beat.sop     = SEGMENTS'($urandom_range(0, (1 << SEGMENTS) - 1));
    beat.eop     = SEGMENTS'($urandom_range(0, (1 << SEGMENTS) - 1));
    beat.count   = (SEGMENTS * SEG_COUNT_W)'($urandom());
    beat.mac_err = SEGMENTS'($urandom_range(0, (1 << SEGMENTS) - 1));
    beat.port    = (SEGMENTS * PORT_W)'($urandom());
    beat.trunc   = SEGMENTS'($urandom_range(0, (1 << SEGMENTS) - 1));
    return beat;
  endfunction

  // a beat that enters the delay line keeps the normalised framing
  function automatic beat_t framed_beat(logic valid);
    beat_t beat;
    beat = random_beat(valid);
    if (!valid) return beat;
    for (int s = 0; s < SEGMENTS; s++) begin
      beat.sop[s] = !packet_open && !closing && (short_packets || ($urandom_range(0, 2) != 0));
      beat.eop[s] = (packet_open || beat.sop[s]) &&
          (closing || force_beat || short_packets || ($urandom_range(0, 2) == 0));
      packet_open = (packet_open || beat.sop[s]) && !beat.eop[s];
    end
    return beat;
  endfunction

  function automatic trail_t random_trail();
    trail_t trail;
    trail.node_valid = STAGES'($urandom());
    for (int k = 0; k < STAGES; k++) trail.node_trail[k] = NODE_W'($urandom());
    trail.par = par_report_t'($urandom());
    return trail;
  endfunction

  function automatic walk_report_t report_of(lane_out_t out, trail_t trail);
    walk_report_t report;
    report.valid      = out.valid;
    report.status     = out.status;
    report.node_valid = trail.node_valid;
    report.node_trail = trail.node_trail;
    report.par        = trail.par;
    return report;
  endfunction

  function automatic void clear_lanes();
    for (int i = 0; i < LANES; i++) begin
      lane_drive[i]   = '0;
      report_drive[i] = '0;
    end
    for (int p = 0; p < PASS_LANES; p++) begin
      pass_drive[p]        = '0;
      pass_report_drive[p] = '0;
    end
  endfunction

  // source side: a new beat in every unstalled cycle, junk otherwise
  initial begin
    beat_if.beat = '0;
    clear_lanes();
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        beat_if.beat = '0;
        clear_lanes();
        continue;
      end
      if (advance) begin
        logic      valid;
        beat_t     beat;
        expect_t   entry;
        lane_out_t lanes [SEGMENTS];
        lane_out_t second [PASS_LANES];
        int        slot;
        int        resumed_segment [PASS_LANES];
        int        resumed_count;
        logic      forced;
        forced = force_beat;
        valid = forced || ($urandom_range(0, 99) < valid_percent);
        beat  = framed_beat(valid);
        force_beat = 1'b0;
        for (int s = 0; s < SEGMENTS; s++) begin
          lanes[s].l4 = '0;
          lanes[s].ip_length = random_outer();
          lanes[s].valid = valid && beat.sop[s];
          lanes[s].md = random_meta();
          lanes[s].status = STATUS_W'({$urandom(), $urandom(), $urandom(), $urandom()});
          lanes[s].status.resumed = 1'b0;
          entry.meta[s] = lanes[s].valid ? lanes[s].md : '0;
          entry.status[s] = lanes[s].valid ? lanes[s].status : '0;
        end

        // at most one packet of each pair of segments resumes, and its result comes from the
        // pair's second-pass lane
        resumed_count = 0;
        for (int p = 0; p < PASS_LANES; p++) begin
          second[p] = '0;
          resumed_segment[p] = 2 * p + $urandom_range(0, 1);
          if (pass_enable && !forced && lanes[resumed_segment[p]].valid &&
              ($urandom_range(0, 99) < resumed_percent)) begin
            lanes[resumed_segment[p]].status.resumed = 1'b1;
            second[p].valid = 1'b1;
            second[p].md = random_meta();
            second[p].status = STATUS_W'({$urandom(), $urandom(), $urandom(), $urandom()});
            second[p].ip_length = random_outer();
            entry.meta[resumed_segment[p]] = second[p].md;
            entry.status[resumed_segment[p]] = second[p].status;
            resumed_count++;
          end
        end
        if (resumed_count > 1) seen_resumed_pairs++;

        // outer ip length at each end, from the lane that gives the packet's result
        entry.iplen = '0;
        if (valid) begin
          int ends;
          ends = 0;
          for (int s = 0; s < SEGMENTS; s++) begin
            if (beat.sop[s]) begin
              logic from_pass;
              from_pass = second[s/2].valid && s == resumed_segment[s/2];
              open_segments = 0;
              open_outer = from_pass ? second[s/2].ip_length : lanes[s].ip_length;
              if (from_pass && open_outer.pending) seen_iplen_resumed++;
            end
            if (beat.sop[s] || open_segments != 0) open_segments++;
            if (beat.eop[s]) begin
              entry.iplen[2*s+:2] = iplen_result(open_outer, open_segments, beat.count[s],
                                                 beat.trunc[s]);
              seen_iplen[entry.iplen[2*s+:2]]++;
              if (entry.iplen[2*s+:2] != 2'd0) begin
                ends++;
                seen_iplen_position[s]++;
              end
              open_segments = 0;
            end
          end
          if (ends >= 2) seen_iplen_two_ends++;
          if (ends == SEGMENTS) seen_iplen_every_end++;
        end
        slot = int'(unstalled % 128);
        for (int i = 0; i < LANES; i++) history[slot][i] = lanes[i];
        for (int p = 0; p < PASS_LANES; p++) pass_history[slot][p] = second[p];
        for (int i = 0; i < LANES + PASS_LANES; i++) trail_history[slot][i] = random_trail();
        if (valid) begin
          entry.beat    = beat;
          entry.entered = unstalled;
          expected.push_back(entry);
          sent++;
        end
        beat_if.beat = beat;
      end else begin
        beat_if.beat = random_beat($urandom_range(0, 1) == 1);
      end

      // lanes hand on what entered lane_delay unstalled cycles ago, held while stalled
      if (unstalled >= lane_delay) begin
        int slot;
        slot = int'((unstalled - lane_delay) % 128);
        for (int i = 0; i < LANES; i++) begin
          lane_drive[i]   = history[slot][i];
          report_drive[i] = report_of(history[slot][i], trail_history[slot][i]);
        end
        for (int p = 0; p < PASS_LANES; p++) begin
          pass_drive[p]        = pass_history[slot][p];
          pass_report_drive[p] = report_of(pass_history[slot][p], trail_history[slot][LANES+p]);
        end
      end else begin
        clear_lanes();
      end

      // receiver
      case (ready_mode)
        0: tready = 1'b1;
        1: tready = ($urandom_range(0, 1) == 1);
        2: tready = ($urandom_range(0, 9) == 0);
        3: tready = ((cycle / 37) % 2 == 0);
        default: tready = ($urandom_range(0, 9) != 0);
      endcase
      if (waits_for_valid && !tvalid) tready = 1'b0;
    end
  end

  // the report of each packet, from the second lane where it resumed
  initial begin
    forever begin
      @(posedge clk);
      #2;
      if (rst_n) begin
        walk_report_t expected_report[LANES];
        for (int s = 0; s < LANES; s++) begin
          expected_report[s] = report_drive[s];
          if (expected_report[s].valid && expected_report[s].status.resumed) begin
            expected_report[s] = pass_report_drive[s/2];
            if (advance) resumed_seen++;
          end
          if (packet_report_seen[s] !== expected_report[s]) begin
            fail($sformatf("packet report of segment %0d differs", s));
          end
        end
      end
    end
  end

  // sink side: order, contents and latency of every beat
  // rst_n as sampled by the last edge
  logic rst_n_sampled = 1'b0;
  always @(posedge clk) rst_n_sampled <= rst_n;

  initial begin
    forever begin
      @(posedge clk);
      #2;
      if (!rst_n_sampled && tvalid) fail("tvalid high in reset");
      if (!rst_n) continue;
      if (tvalid) begin
        if (expected.size() == 0) begin
          fail("beat with none expected");
        end else begin
          expect_t head;
          head = expected[0];
          if (!head_seen) begin
            longint passed;
            passed = unstalled + longint'(advance) - (head.entered + 1);
            if (passed != latency_expected) begin
              fail($sformatf("beat from unstalled cycle %0d shown after %0d", head.entered, passed
                   ));
            end
            head_seen = 1'b1;
          end
          if (tdata !== head.beat.data || tsop !== head.beat.sop || teop !== head.beat.eop
              || tcount !== head.beat.count || terr !== head.beat.mac_err
              || tport !== head.beat.port || ttrunc !== head.beat.trunc) begin
            fail($sformatf("beat from unstalled cycle %0d differs", head.entered));
          end
          if (tmeta !== head.meta || tstatus !== head.status) begin
            fail($sformatf("metadata of beat from unstalled cycle %0d differs", head.entered));
          end
          // every lane part reads none, so no check has a result
          if (tl4 !== '0) begin
            fail($sformatf("L4 result beside beat from unstalled cycle %0d", head.entered));
          end
          if (tiplen !== head.iplen) begin
            fail($sformatf("ip length results %b beside beat from unstalled cycle %0d, expected %b",
                           tiplen, head.entered, head.iplen));
          end
          if (tready) begin
            void'(expected.pop_front());
            head_seen = 1'b0;
            received++;
          end
        end
      end
      unstalled += longint'(advance);
    end
  end

  task automatic run(int cycles, int mode, int percent);
    ready_mode    = mode;
    valid_percent = percent;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain_out();
    ready_mode = 0;
    repeat (latency_expected + 8) @(posedge clk);
    valid_percent = 70;
  endtask

  // A mode write on an idle block: the mode changes in cycle c, the clear follows in c+1. With
  // beat_at_clear a beat enters in the clear cycle, and it must leave at the new latency.
  task automatic switch_mode(logic enable, logic beat_at_clear = 1'b0);
    // the registers refuse a mode write while a packet is open, so the last one is closed first
    closing = 1'b1;
    valid_percent = 100;
    while (packet_open) @(posedge clk);
    @(posedge clk);
    closing = 1'b0;
    valid_percent = 0;
    ready_mode = 0;
    repeat (latency_expected + 8) @(posedge clk);
    #1;
    if (!empty) fail("block not empty after draining");
    #2;
    for (int i = 0; i < 128; i++) begin
      for (int lane = 0; lane < LANES; lane++) history[i][lane] = '0;
      for (int p = 0; p < PASS_LANES; p++) pass_history[i][p] = '0;
    end
    latency_expected = enable ? LATENCY_ON : LATENCY_OFF;
    lane_delay = latency_expected - LAT_EGRESS;
    force_beat = beat_at_clear;
    @(posedge clk);
    #1;
    pass_enable = enable;
    pass_clear = 1'b1;
    #1;
    if (force_beat) fail("no beat entered in the clear cycle");
    @(posedge clk);
    #1;
    pass_clear = 1'b0;
  endtask

  task automatic apply_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    packet_open = 1'b0;
    open_segments = 0;
    expected.delete();
    head_seen = 1'b0;
    unstalled = 0;
    @(posedge clk);
    #2;
    if (!advance) fail("advance low in the first cycle after reset");
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd5150 + 32'(seed) - 1));
    apply_reset();
    run(400, 0, 70);
    run(3000, 1, 80);
    run(2000, 2, 100);
    run(2000, 3, 60);
    run(2000, 4, 100);
    waits_for_valid = 1'b1;
    run(2000, 1, 30);
    waits_for_valid = 1'b0;
    valid_percent   = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // reset in mid-traffic: nothing old leaves afterwards
    run(500, 1, 100);
    valid_percent = 0;
    ready_mode = 0;
    apply_reset();
    repeat (2 * latency_expected) begin
      @(posedge clk);
      #3;
      if (tvalid) fail("stale beat after reset");
    end
    run(2000, 4, 90);
    valid_percent = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // traffic, idle, second pass on, traffic, idle, off, traffic: nothing leaves twice
    run(800, 0, 100);
    valid_percent = 0;
    drain_out();
    switch_mode(1'b1);
    resumed_percent = 40;
    run(3000, 1, 90);
    run(2000, 4, 100);
    valid_percent = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));
    switch_mode(1'b1, 1'b1);
    run(1500, 2, 100);
    valid_percent = 0;
    drain_out();
    switch_mode(1'b0, 1'b1);
    run(1500, 1, 80);
    valid_percent = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // reset in mid-traffic with the second pass on
    switch_mode(1'b1);
    run(500, 4, 100);
    valid_percent = 0;
    ready_mode = 0;
    apply_reset();
    pass_enable = 1'b0;
    latency_expected = LATENCY_OFF;
    lane_delay = LATENCY_OFF - LAT_EGRESS;
    repeat (2 * LATENCY_ON) begin
      @(posedge clk);
      #3;
      if (tvalid) fail("stale beat after reset");
    end
    run(1000, 1, 90);
    valid_percent = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // four segments: packets in every segment of a beat, both pairs resuming
    if (SEGMENTS > 2) begin
      switch_mode(1'b1);
      short_packets = 1'b1;
      run(1500, 1, 100);
      run(1000, 0, 100);
      short_packets = 1'b0;
      run(1500, 4, 90);
      valid_percent = 0;
      drain_out();
      if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));
    end

    if (received < 8000) fail($sformatf("only %0d beats checked", received));
    if (resumed_seen < 300) fail($sformatf("only %0d resumed packets", resumed_seen));
    $display("ip length results none %0d good %0d bad %0d unverified %0d", seen_iplen[0],
             seen_iplen[1], seen_iplen[2], seen_iplen[3]);
    $display("ip length from the second lane %0d, beats with two ends checked %0d",
             seen_iplen_resumed, seen_iplen_two_ends);
    for (int s = 0; s < SEGMENTS; s++) begin
      $display("ip length results in segment %0d: %0d", s, seen_iplen_position[s]);
      if (seen_iplen_position[s] < 100) fail($sformatf("too few ip length results in segment %0d", s));
    end
    if (SEGMENTS > 2) begin
      $display("beats with an ip length result in every segment %0d, with two resumed %0d",
               seen_iplen_every_end, seen_resumed_pairs);
      if (seen_iplen_every_end < 100 || seen_resumed_pairs < 100) begin
        fail("too few beats with every end or both pairs resumed");
      end
    end
    for (int r = 0; r < 4; r++) begin
      if (seen_iplen[r] < 100) fail($sformatf("only %0d ip length results %0d", seen_iplen[r], r));
    end
    if (seen_iplen_resumed < 100 || seen_iplen_two_ends < 100) fail("too few ip length cases");

    if (errors == 0) begin
      $display("TEST tb_egress PASS");
      $finish;
    end else begin
      $display("TEST tb_egress FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST tb_egress FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST tb_egress FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
