module tb_csum_check;
  import rpe_pkg::*;

  // timing from the package, coding from the interface document
  localparam int LATENCY_EXPECTED = LATENCY;
  localparam int LANE_DELAY = LATENCY - LAT_EGRESS;
  localparam int SEGMENT = 128;
  localparam int RESULT_W = 2;
  localparam int L4_W = SEGMENTS * L4_CHECKS * RESULT_W;
  localparam int JUMBO = 9216;
  localparam longint WATCHDOG = 600000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  rpe_beat_if beat_if ();
  rpe_lane_out_if lane[LANES] ();
  lane_out_t lane_drive[LANES];

  for (genvar i = 0; i < LANES; i++) begin : g_head
    assign lane[i].out = lane_drive[i];
  end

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
  logic [                L4_W-1:0] tl4;
  logic [     SEGMENTS*RESULT_W-1:0] tiplen;

  // the second pass stays off here, its lanes and reports idle
  rpe_lane_out_if pass_lane[PASS_LANES] ();
  rpe_report_if report[LANES] ();
  rpe_report_if pass_report[PASS_LANES] ();
  rpe_report_if packet_report[LANES] ();
  logic empty;

  for (genvar i = 0; i < LANES; i++) begin : g_report
    assign report[i].report = '0;
  end

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pass
    assign pass_lane[p].out      = '0;
    assign pass_report[p].report = '0;
  end

  rpe_egress u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .pass_enable   (1'b0),
      .pass_clear    (1'b0),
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

  // ones' complement sum as the interface document defines it: words paired from packet
  // offset 0, carries folded back until the value fits in 16 bits
  function automatic int unsigned fold(longint unsigned value);
    while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
    return int'(value);
  endfunction

  class packet_c;
    int              length;
    byte unsigned    data[];
    logic            gap;
    int              start_segment;
    int              sent;
    l4_part_t        part[L4_CHECKS];
    logic            mac_err;
    logic            trunc;
    l4_result_e      expected[L4_CHECKS];
    ip_length_part_t outer;
    logic [1:0]      outer_expected;

    // bytes from the end of the window to the end of the packet
    function int unsigned tail_sum();
      longint unsigned total;
      int capacity;
      capacity = gap ? SEGMENT : 2 * SEGMENT;
      total = 0;
      for (int i = capacity; i < length; i++) begin
        total += (i % 2 == 0) ? (longint'(data[i]) << 8) : longint'(data[i]);
      end
      return fold(total);
    endfunction

    // the specification's sum of [first, length)
    function int unsigned sum_from(int first);
      longint unsigned total;
      total = 0;
      for (int i = first; i < length; i++) begin
        total += (i % 2 == 0) ? (longint'(data[i]) << 8) : longint'(data[i]);
      end
      return fold(total);
    endfunction

    // a part with a range start past the window is judged by the sum of the range itself
    function void predict();
      for (int k = 0; k < L4_CHECKS; k++) begin
        l4_result_e result;
        int         total;
        if (part[k].nonzero_from != '0) begin
          total = sum_from(2 * SEGMENT + int'(part[k].nonzero_from));
        end else begin
          total = fold(longint'(part[k].sum) + longint'(tail_sum()));
        end
        if (!part[k].pending) begin
          result = part[k].result;
        end else if (part[k].to_end || (length == int'(part[k].range_end))) begin
          result = (total == 16'hffff) ? L4_GOOD : L4_BAD;
        end else begin
          result = L4_UNVERIFIED;
        end
        if (result != L4_NONE && (mac_err || trunc)) result = L4_UNVERIFIED;
        expected[k] = result;
      end

      // outer ip length: none, unverified when truncated by the block, bad past the packet
      // length, good otherwise, whatever the MAC error
      if (!outer.pending) outer_expected = 2'd0;
      else if (trunc) outer_expected = 2'd3;
      else if (int'(outer.ip_end) > length) outer_expected = 2'd2;
      else outer_expected = 2'd1;
    endfunction
  endclass

  // one expected transmit beat
  typedef struct {
    beat_t                          beat;
    logic [L4_W-1:0]                l4;
    logic [SEGMENTS*RESULT_W-1:0]   iplen;
    longint                         entered;
  } expect_t;

  expect_t   expected          [  $];
  lane_out_t history           [128][LANES];
  longint    unstalled = 0;
  logic      head_seen = 1'b0;
  int        received = 0;
  int        valid_percent = 70;
  int        start_percent = 70;
  int        ready_mode = 0;
  int        long_length = 0;
  packet_c   current = null;

  // what the stimulus reached
  int        seen_start[SEGMENTS];
  int        seen_gap = 0;
  int        seen_two_ends = 0;
  int        seen_every_end = 0;
  int        seen_three_sums = 0;
  int        seen_start_end_1_after_end_0 = 0;
  int        seen_l4_position[SEGMENTS][4];
  int        seen_iplen_position[SEGMENTS][4];
  logic      short_only = 1'b0;
  int        seen_jumbo = 0;
  int        seen_mac_err = 0;
  int        seen_trunc = 0;
  int        seen_count_zero = 0;
  int        seen_count_above = 0;
  int        seen_result[4];
  int        seen_pending_result[4];
  int        seen_past_result[4];
  int        seen_past_zero = 0;
  int        seen_no_lane = 0;
  int        no_lane_percent = 0;
  int        seen_iplen[4];
  int        seen_iplen_equal = 0;
  int        seen_iplen_one_over = 0;
  int        seen_iplen_trailer = 0;
  int        seen_iplen_mac_err = 0;
  int        seen_iplen_two_ends = 0;
  int        seen_iplen_every_end = 0;
  int        seen_iplen_long = 0;

  // an outer ip end at, just around, below or above the packet length, or anywhere
  function automatic ip_length_part_t random_outer(int length);
    ip_length_part_t part;
    int              kind;
    int              value;
    part.pending = 1'b1;
    kind = $urandom_range(0, 99);
    if (kind < 20) begin
      part.pending = 1'b0;
      value = $urandom();
    end else if (kind < 35) value = length;
    else if (kind < 45) value = length - 1;
    else if (kind < 55) value = length + 1;
    else if (kind < 70) value = $urandom_range(0, length);
    else if (kind < 85) value = length + 1 + $urandom_range(0, 2000);
    else value = $urandom();
    part.ip_end = IP_END_W'(value);
    return part;
  endfunction

  function automatic int random_length();
    int pick;
    if (long_length != 0) begin
      pick = long_length;
      long_length = 0;
      return pick;
    end
    if (short_only) return $urandom_range(1, SEGMENT);
    pick = $urandom_range(0, 99);
    if (pick < 35) return $urandom_range(1, SEGMENT);
    if (pick < 60) return $urandom_range(SEGMENT + 1, 3 * SEGMENT);
    if (pick < 80) return $urandom_range(3 * SEGMENT + 1, 1500);
    if (pick < 94) return $urandom_range(1501, JUMBO);
    return JUMBO;
  endfunction

  // packets whose check starts past the window, as the second pass leaves an ICMPv4 check
  typedef struct {
    int length;
    int from;
    int pattern;
  } past_t;

  past_t past_queue[$];

  // bytes from the range start a to the end: zero with a non-zero byte before a (0), zero from
  // the window on (1), 0xffff across a (2) or at the end (3), one low bit at the end (4) or at a
  // (5), random bytes brought to a good sum (6), random bytes (7)
  function automatic void past_bytes(packet_c packet, int a, int pattern);
    int word;
    int total;
    for (int i = a; i < packet.length; i++) begin
      packet.data[i] = (pattern == 7) ? 8'($urandom()) : 8'h00;
    end
    packet.data[a-1] = 8'h5a;
    case (pattern)
      1: for (int i = 2 * SEGMENT; i < a; i++) packet.data[i] = 8'h00;
      2: begin
        packet.data[a]   = 8'hff;
        packet.data[a+1] = 8'hff;
      end
      3: begin
        packet.data[packet.length-2] = 8'hff;
        packet.data[packet.length-1] = 8'hff;
      end
      4: packet.data[packet.length-1] = 8'h01;
      5: packet.data[a] = 8'h01;
      6: begin
        for (int i = a; i < packet.length; i++) packet.data[i] = 8'($urandom());
        word = a + a % 2;
        word = word + 2 * $urandom_range(0, (packet.length - word) / 2 - 1);
        packet.data[word]   = 8'h00;
        packet.data[word+1] = 8'h00;
        total = packet.sum_from(a);
        packet.data[word]   = 8'(~total >> 8);
        packet.data[word+1] = 8'(~total);
      end
      default: ;
    endcase
  endfunction

  // the lane part subtracts the bytes from the window to a, which the running sum adds
  function automatic l4_part_t past_part(packet_c packet, int from);
    l4_part_t        part;
    longint unsigned total;
    total = 0;
    for (int i = 2 * SEGMENT; i < 2 * SEGMENT + from; i++) begin
      total += (i % 2 == 0) ? (longint'(packet.data[i]) << 8) : longint'(packet.data[i]);
    end
    part              = '0;
    part.pending      = 1'b1;
    part.to_end       = 1'($urandom());
    part.range_end    = part.to_end ? '0 : 17'(packet.length);
    part.sum          = 16'(16'hffff - fold(total));
    part.nonzero_from = SUM_OFFSET_W'(from);
    return part;
  endfunction

  function automatic packet_c new_packet(int segment);
    packet_c packet;
    int      pattern;
    int      past_check;
    past_t   past;
    packet               = new();
    packet.length        = random_length();
    packet.start_segment = segment;
    packet.gap           = (segment == SEGMENTS - 1) && ($urandom_range(0, 3) == 0);
    packet.sent          = 0;
    packet.mac_err       = ($urandom_range(0, 11) == 0);
    packet.trunc         = ($urandom_range(0, 11) == 0);
    past_check           = -1;
    if (past_queue.size() != 0) begin
      past           = past_queue.pop_front();
      packet.length  = past.length;
      packet.gap     = 1'b0;
      packet.mac_err = 1'b0;
      packet.trunc   = 1'b0;
      past_check     = $urandom_range(0, L4_CHECKS - 1);
    end else if (!packet.gap && packet.length > 2 * SEGMENT + 9 && $urandom_range(0, 4) == 0) begin
      past.from    = $urandom_range(1, (packet.length > 3 * SEGMENT + 136) ? 255 :
                                    packet.length - 2 * SEGMENT - 9);
      past.pattern = $urandom_range(0, 7);
      past_check   = $urandom_range(0, L4_CHECKS - 1);
    end
    packet.data          = new[packet.length];
    pattern              = $urandom_range(0, 19);
    for (int i = 0; i < packet.length; i++) begin
      if (pattern == 0) packet.data[i] = 8'h00;
      else if (pattern == 1) packet.data[i] = 8'hff;
      else packet.data[i] = 8'($urandom());
    end
    if (past_check >= 0) past_bytes(packet, 2 * SEGMENT + past.from, past.pattern);

    for (int k = 0; k < L4_CHECKS; k++) begin
      l4_part_t part;
      int       kind;
      int       good;
      if (k == past_check) begin
        packet.part[k] = past_part(packet, past.from);
        if (past.pattern <= 1) seen_past_zero++;
        continue;
      end
      part           = '0;
      part.result    = l4_result_e'($urandom_range(0, 3));
      part.pending   = 1'b0;
      part.to_end    = 1'($urandom());
      part.sum       = 16'($urandom());
      part.range_end = 17'($urandom());
      kind           = $urandom_range(0, 99);
      if (kind >= 25) begin
        part.pending = 1'b1;
        part.to_end  = ($urandom_range(0, 6) == 0);
        kind         = $urandom_range(0, 9);
        if (kind < 7) part.range_end = 17'(packet.length);
        else if (kind == 7) part.range_end = 17'(packet.length + 1);
        else if (kind == 8) part.range_end = 17'(packet.length - 1);
        good = 16'hffff - packet.tail_sum();
        kind = $urandom_range(0, 9);
        if (kind < 6) part.sum = 16'(good);
        else if (kind == 6 && good == 0) part.sum = 16'hffff;
        else if (kind == 6 && good == 16'hffff) part.sum = 16'h0000;
      end
      packet.part[k] = part;
    end
    packet.outer = random_outer(packet.length);

    // a packet past 2^17 bytes carries a pending ip end, so that a wrapping length shows
    if (packet.length >= (1 << IP_END_W)) begin
      packet.trunc = 1'b0;
      packet.outer.pending = 1'b1;
    end
    packet.predict();

    seen_start[segment]++;
    seen_iplen[packet.outer_expected]++;
    if (packet.outer.pending && !packet.trunc) begin
      if (int'(packet.outer.ip_end) == packet.length) seen_iplen_equal++;
      if (int'(packet.outer.ip_end) == packet.length + 1) seen_iplen_one_over++;
      if (int'(packet.outer.ip_end) < packet.length) seen_iplen_trailer++;
      if (packet.mac_err) seen_iplen_mac_err++;
      if (packet.length >= (1 << IP_END_W)) seen_iplen_long++;
    end
    if (packet.gap) seen_gap++;
    if (packet.length == JUMBO) seen_jumbo++;
    if (packet.mac_err) seen_mac_err++;
    if (packet.trunc) seen_trunc++;
    for (int k = 0; k < L4_CHECKS; k++) begin
      if (packet.part[k].pending) seen_pending_result[int'(packet.expected[k])]++;
      else seen_result[int'(packet.expected[k])]++;
      if (packet.part[k].nonzero_from != '0) seen_past_result[int'(packet.expected[k])]++;
    end
    return packet;
  endfunction

  function automatic logic [BEAT_W-1:0] random_data();
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < BEAT_W / 32; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  // next beat of the stream, with the lane parts of its starts and the results of its ends
  task automatic next_beat(input logic valid, output beat_t beat, output logic [L4_W-1:0] l4,
                           output logic [SEGMENTS*RESULT_W-1:0] iplen,
                           output lane_out_t lanes[SEGMENTS]);
    int   ends = 0;
    int   last_end = -2;
    int   summed = 0;
    int   outer_ends = 0;
    logic iplen_differs = 1'b0;
    beat         = '0;
    beat.valid   = valid;
    beat.data    = random_data();
    beat.count   = (SEGMENTS * SEG_COUNT_W)'($urandom());
    beat.mac_err = SEGMENTS'($urandom());
    beat.trunc   = SEGMENTS'($urandom());
    beat.port    = (SEGMENTS * PORT_W)'($urandom());
    l4           = '0;
    iplen        = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      lanes[s] = '0;
      // a lane part without a start is never read
      lanes[s].ip_length = ip_length_part_t'($urandom());
    end
    if (!valid) return;

    for (int s = 0; s < SEGMENTS; s++) begin
      if (current == null && ($urandom_range(0, 99) < start_percent)) begin
        current = new_packet(s);
        summed = 0;
        beat.sop[s] = 1'b1;
        lanes[s].valid = 1'b1;
        lanes[s].status.gap = current.gap;
        for (int k = 0; k < L4_CHECKS; k++) lanes[s].l4[k] = current.part[k];
        lanes[s].ip_length = current.outer;
        // a start whose lane gave no part has no check, whatever the part bits hold
        if ($urandom_range(0, 99) < no_lane_percent) begin
          lanes[s].valid = 1'b0;
          for (int k = 0; k < L4_CHECKS; k++) begin
            lanes[s].l4[k] = l4_part_t'({$urandom(), $urandom(), $urandom()});
            current.expected[k] = L4_NONE;
          end
          lanes[s].ip_length = ip_length_part_t'($urandom());
          lanes[s].ip_length.pending = 1'b1;
          current.outer_expected = 2'd0;
          seen_no_lane++;
        end
        if (last_end == s - 1 && current.length <= SEGMENT) seen_start_end_1_after_end_0++;
      end
      if (current == null) continue;

      for (int i = 0; i < SEGMENT; i++) begin
        if (current.sent + i < current.length) begin
          beat.data[(s*SEGMENT+i)*8+:8] = current.data[current.sent+i];
        end
      end
      // segments that the running sum adds in this beat
      if (current.sent >= (current.gap ? SEGMENT : 2 * SEGMENT)) summed++;

      if (current.sent + SEGMENT >= current.length) begin
        int count;
        count = current.length - current.sent;
        beat.eop[s] = 1'b1;
        beat.mac_err[s] = current.mac_err;
        beat.trunc[s] = current.trunc;
        if (count == SEGMENT && $urandom_range(0, 3) == 0) begin
          count = 0;
          seen_count_zero++;
        end else if (count == SEGMENT && $urandom_range(0, 2) == 0) begin
          count = $urandom_range(SEGMENT + 1, 255);
          seen_count_above++;
        end
        beat.count[s] = 8'(count);
        for (int k = 0; k < L4_CHECKS; k++) begin
          l4[(s*L4_CHECKS+k)*RESULT_W+:RESULT_W] = current.expected[k];
        end
        iplen[s*RESULT_W+:RESULT_W] = current.outer_expected;
        if (current.outer_expected != 2'd0) outer_ends++;
        if (current.outer_expected != iplen[RESULT_W-1:0]) iplen_differs = 1'b1;
        for (int k = 0; k < L4_CHECKS; k++) begin
          if (current.part[k].pending) seen_l4_position[s][int'(current.expected[k])]++;
        end
        seen_iplen_position[s][current.outer_expected]++;
        if (summed >= 3 && (current.part[0].pending || current.part[1].pending)) seen_three_sums++;
        ends++;
        last_end = s;
        current = null;
      end else begin
        current.sent += SEGMENT;
      end
    end
    if (ends >= 2) seen_two_ends++;
    if (ends == SEGMENTS) seen_every_end++;
    if (outer_ends == SEGMENTS && iplen_differs) seen_iplen_two_ends++;
    if (outer_ends == SEGMENTS) seen_iplen_every_end++;
  endtask

  // source side: a new beat in every unstalled cycle, junk otherwise
  initial begin
    beat_if.beat = '0;
    for (int i = 0; i < LANES; i++) lane_drive[i] = '0;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        beat_if.beat = '0;
        for (int i = 0; i < LANES; i++) lane_drive[i] = '0;
        continue;
      end
      if (advance) begin
        logic            valid;
        beat_t           beat;
        logic [L4_W-1:0] l4;
        logic [SEGMENTS*RESULT_W-1:0] iplen;
        lane_out_t       lanes[SEGMENTS];
        int              slot;
        valid = ($urandom_range(0, 99) < valid_percent);
        next_beat(valid, beat, l4, iplen, lanes);
        slot = int'(unstalled % 128);
        for (int i = 0; i < LANES; i++) history[slot][i] = lanes[i];
        if (valid) begin
          expect_t entry;
          entry.beat    = beat;
          entry.l4      = l4;
          entry.iplen   = iplen;
          entry.entered = unstalled;
          expected.push_back(entry);
        end
        beat_if.beat = beat;
      end else begin
        beat_if.beat = '{valid: 1'($urandom()), data: random_data(), sop: SEGMENTS'($urandom()),
                         eop: SEGMENTS'($urandom()), count: (SEGMENTS * SEG_COUNT_W)'($urandom()),
                         mac_err: SEGMENTS'($urandom()), port: (SEGMENTS * PORT_W)'($urandom()),
                         trunc: SEGMENTS'($urandom())};
      end

      // lanes hand on what entered LANE_DELAY unstalled cycles ago, held while stalled
      for (int i = 0; i < LANES; i++) begin
        lane_drive[i] = (unstalled >= LANE_DELAY) ? history[int'((unstalled-LANE_DELAY)%128)][i] : '0;
      end

      case (ready_mode)
        0: tready = 1'b1;
        1: tready = ($urandom_range(0, 1) == 1);
        2: tready = ($urandom_range(0, 9) == 0);
        3: tready = ((cycle / 37) % 2 == 0);
        default: tready = ($urandom_range(0, 9) != 0);
      endcase
    end
  end

  // freezes at every point of the checksum path
  int stall_ahead_start = 0;
  int stall_ahead_end = 0;
  int stall_line_end = 0;
  int stall_open_pending = 0;
  int stall_sum_stage[3];

  always @(posedge clk) begin
    if (rst_n && !advance) begin
      if (u_dut.ahead_valid && u_dut.ahead_sop != '0) stall_ahead_start++;
      if (u_dut.ahead_valid && u_dut.ahead_eop != '0) stall_ahead_end++;
      if (u_dut.line_out.valid && u_dut.line_out.eop != '0) stall_line_end++;
      if (u_dut.u_csum.packet_q.open && u_dut.u_csum.packet_q.part[0].pending) stall_open_pending++;
      if (u_dut.u_line.u_seg_sum.group_valid) stall_sum_stage[0]++;
      if (u_dut.u_line.u_seg_sum.total_valid) stall_sum_stage[1]++;
      if (u_dut.u_line.u_seg_sum.sum_valid) stall_sum_stage[2]++;
    end
  end

  // sink side: every beat in order with its results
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
            if (passed != LATENCY_EXPECTED) begin
              fail($sformatf("beat from unstalled cycle %0d shown after %0d", head.entered, passed
                   ));
            end
            head_seen = 1'b1;
          end
          if (tdata !== head.beat.data || tsop !== head.beat.sop || teop !== head.beat.eop) begin
            fail($sformatf("beat from unstalled cycle %0d differs", head.entered));
          end
          if (tl4 !== head.l4) begin
            fail($sformatf("L4 results %h beside beat from unstalled cycle %0d, expected %h", tl4,
                           head.entered, head.l4));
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

  // finish the open packet, then let every beat leave
  task automatic drain_out();
    start_percent = 0;
    valid_percent = 100;
    while (current != null) @(posedge clk);
    valid_percent = 0;
    ready_mode = 0;
    repeat (LATENCY_EXPECTED + 8) @(posedge clk);
    start_percent = 70;
    valid_percent = 70;
  endtask

  task automatic apply_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    current = null;
    expected.delete();
    head_seen = 1'b0;
    unstalled = 0;
  endtask

  task automatic expect_hit(string what, int count);
    $display("  %-46s %0d", what, count);
    if (count == 0) fail($sformatf("stimulus never reached: %s", what));
  endtask

  int past_from[] = '{1, 2, 3, 63, 64, 126, 127, 128, 129, 130, 191, 254, 255};

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd7717 + 32'(seed) - 1));
    apply_reset();
    run(2000, 0, 80);
    run(6000, 1, 85);
    run(3000, 2, 100);
    run(4000, 3, 60);
    run(6000, 4, 100);
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // a range start at each phase of the two segments after the window, with zero and
    // near-zero sums, the packet ending soon after it, at or past a segment end, or later
    foreach (past_from[i]) begin
      for (int pattern = 0; pattern < 8; pattern++) begin
        past_t past;
        int    tails[];
        tails = '{8, 9, SEGMENT - (past_from[i] % SEGMENT), SEGMENT + 1 - (past_from[i] % SEGMENT),
                  200, 700};
        past.from    = past_from[i];
        past.pattern = pattern;
        past.length  = 2 * SEGMENT + past.from + tails[$urandom_range(0, tails.size() - 1)];
        if (past.length < 2 * SEGMENT + past.from + 8) past.length += SEGMENT;
        past_queue.push_back(past);
      end
    end
    start_percent = 100;
    while (past_queue.size() != 0) run(1, 4, 90);
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // packets past the 17-bit IP end, so that a wrapping length would match a short range end
    long_length = (1 << 17) + 1000;
    run(10, 4, 100);
    drain_out();
    long_length = (1 << 18) + 300;
    run(10, 1, 100);
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // reset in mid-packet: nothing old leaves, and the next packets start clean
    start_percent = 100;
    long_length = 5000;
    run(300, 1, 100);
    valid_percent = 0;
    ready_mode = 0;
    apply_reset();
    repeat (2 * LATENCY_EXPECTED) begin
      @(posedge clk);
      #3;
      if (tvalid) fail("stale beat after reset");
    end
    // starts without a lane part, which the block never presents, so assertions are off for
    // this phase and a reset clears the checkers' shadow state after it. such a start must open
    // no check
    $assertoff;
    no_lane_percent = 25;
    run(2000, 4, 90);
    drain_out();
    no_lane_percent = 0;
    valid_percent = 0;
    ready_mode = 0;
    apply_reset();
    $asserton;
    valid_percent = 70;
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    start_percent = 70;
    run(4000, 4, 90);
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // four segments: short packets in every segment, so that one beat ends four
    if (SEGMENTS > 2) begin
      short_only = 1'b1;
      start_percent = 100;
      run(2000, 0, 100);
      run(2000, 4, 90);
      short_only = 1'b0;
      start_percent = 70;
      drain_out();
      if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));
    end

    if (received < 15000) fail($sformatf("only %0d beats checked", received));

    $display("stimulus reached:");
    for (int s = 1; s < SEGMENTS; s++) begin
      expect_hit($sformatf("packets starting in segment %0d", s), seen_start[s]);
    end
    expect_hit("head gap packets", seen_gap);
    expect_hit("beats with two ends", seen_two_ends);
    expect_hit("start and end in a segment after an end", seen_start_end_1_after_end_0);
    expect_hit("9,216-byte packets", seen_jumbo);
    expect_hit("MAC error ends", seen_mac_err);
    expect_hit("truncated ends", seen_trunc);
    expect_hit("full end segment with count 0", seen_count_zero);
    expect_hit("full end segment with count above 128", seen_count_above);
    for (int r = 0; r < 4; r++) begin
      expect_hit($sformatf("lane result %s", l4_result_e'(r)), seen_result[r]);
    end
    for (int r = 1; r < 4; r++) begin
      expect_hit($sformatf("pending check finished %s", l4_result_e'(r)), seen_pending_result[r]);
    end
    for (int r = 1; r < 4; r++) begin
      expect_hit($sformatf("check past the window finished %s", l4_result_e'(r)),
                 seen_past_result[r]);
    end
    expect_hit("check past the window over zero bytes", seen_past_zero);
    for (int r = 0; r < 4; r++) begin
      expect_hit($sformatf("ip length result %s", ip_length_result_e'(r)), seen_iplen[r]);
    end
    expect_hit("ip end equal to the packet length", seen_iplen_equal);
    expect_hit("ip end one past the packet length", seen_iplen_one_over);
    expect_hit("ip end before the packet end", seen_iplen_trailer);
    expect_hit("ip length check with a MAC error", seen_iplen_mac_err);
    expect_hit("beats with ends of different ip length results", seen_iplen_two_ends);
    expect_hit("ip length check on a packet past 2^17 bytes", seen_iplen_long);
    expect_hit("starts without a lane part", seen_no_lane);
    if (SEGMENTS > 2) begin
      expect_hit("beats with an end in every segment", seen_every_end);
      expect_hit("checks finished after three sums in the end beat", seen_three_sums);
      expect_hit("beats with an ip length result in every segment", seen_iplen_every_end);
      for (int s = 0; s < SEGMENTS; s++) begin
        for (int r = 1; r < 4; r++) begin
          expect_hit($sformatf("pending check finished %s in segment %0d", l4_result_e'(r), s),
                     seen_l4_position[s][r]);
          expect_hit($sformatf("ip length result %s in segment %0d", ip_length_result_e'(r), s),
                     seen_iplen_position[s][r]);
        end
      end
    end
    expect_hit("freeze with a start in the next beat", stall_ahead_start);
    expect_hit("freeze with an end in the next beat", stall_ahead_end);
    expect_hit("freeze with an end leaving", stall_line_end);
    expect_hit("freeze with a pending check open", stall_open_pending);
    for (int i = 0; i < 3; i++) expect_hit($sformatf("freeze in segment sum cycle %0d", i + 1),
                                           stall_sum_stage[i]);

    if (errors == 0) begin
      $display("TEST tb_csum_check PASS");
      $finish;
    end else begin
      $display("TEST tb_csum_check FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST tb_csum_check FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST tb_csum_check FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
