module tb_deep_capture;
  import rpe_pkg::*;

  parameter int DEPTH = rpe_pkg::DEFAULT_SKID_DEPTH;
  parameter int HOLD = rpe_pkg::DEFAULT_HOLD_WAIT;
  localparam int SEG_W = SEG_BYTES * 8;
  localparam int LAST = SEGMENTS - 1;
  localparam int BOUND = deep_bound(HOLD);
  localparam int LIVE = LAT_HEAD + LAT_WALK + pass_wait(HOLD);
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // clock, reset, advance
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic advance = 1'b1;

  always #1 clk = ~clk;

  // receive port
  logic                            s_axis_tvalid = 1'b0;
  logic                            s_axis_tready;
  logic [              BEAT_W-1:0] s_axis_tdata = '0;
  logic [            SEGMENTS-1:0] s_axis_tsop = '0;
  logic [            SEGMENTS-1:0] s_axis_teop = '0;
  logic [SEGMENTS*SEG_COUNT_W-1:0] s_axis_tcount = '0;
  logic [            SEGMENTS-1:0] s_axis_terr = '0;
  logic [     SEGMENTS*PORT_W-1:0] s_axis_tport = '0;

  logic [            SEGMENTS-1:0] admit;
  logic                            empty;
  logic [                    31:0] rx_dropped;
  logic [                    31:0] rx_truncated;
  logic [                    31:0] rx_stray;

  rpe_beat_if beat_if ();
  rpe_head_if head_if [LANES] ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_deep_if deep_if [PASS_LANES] ();

  head_t                 lane_head  [LANES];
  logic                  read_req   [PASS_LANES];
  logic [DEEP_IDX_W-1:0] read_index [PASS_LANES];
  logic [    DEEP_W-1:0] port_data  [PASS_LANES];
  logic [DEEP_LEN_W-1:0] port_count [PASS_LANES];
  logic                  port_ended [PASS_LANES];
  logic                  port_trunc [PASS_LANES];

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    assign lane_head[s] = head_if[s].head;
  end

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_deep
    assign deep_if[p].read  = read_req[p];
    assign deep_if[p].index = read_index[p];
    assign port_data[p]     = deep_if[p].data;
    assign port_count[p]    = deep_if[p].count;
    assign port_ended[p]    = deep_if[p].ended;
    assign port_trunc[p]    = deep_if[p].trunc;
  end

  rpe_ingress #(
      .SKID_DEPTH(DEPTH),
      .HOLD_WAIT (HOLD)
  ) dut (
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

  // stimulus

  typedef struct {
    bit               sop;
    bit               eop;
    int               count;
    logic [SEG_W-1:0] data;
  } seg_t;

  typedef struct {
    bit   reset;
    bit   valid;
    seg_t seg[SEGMENTS];
  } item_t;

  item_t stim_q[$];
  seg_t  seg_stream[$];

  typedef enum int {
    ADV_HIGH,
    ADV_LOW,
    ADV_RANDOM
  } adv_mode_e;

  adv_mode_e adv_mode = ADV_HIGH;
  int adv_percent = 100;

  function automatic logic [SEG_W-1:0] random_data();
    logic [SEG_W-1:0] d;
    for (int w = 0; w < SEG_W / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  // the count of a segment that does not end carries noise
  function automatic seg_t seg_make(bit sop, bit eop, int count);
    seg_t s;
    s.sop   = sop;
    s.eop   = eop;
    s.count = eop ? count : $urandom_range(0, 255);
    s.data  = random_data();
    return s;
  endfunction

  function automatic seg_t seg_idle();
    return seg_make(1'b0, 1'b0, 0);
  endfunction

  function automatic void send_beat(seg_t segs[SEGMENTS]);
    item_t it;
    it.reset = 1'b0;
    it.valid = 1'b1;
    it.seg   = segs;
    stim_q.push_back(it);
  endfunction

  // segment 1 of a two-segment case goes to the last segment with four
  function automatic void send(seg_t s0, seg_t s1);
    seg_t segs[SEGMENTS];
    segs[0] = s0;
    for (int s = 1; s < LAST; s++) begin
      segs[s] = seg_idle();
    end
    segs[LAST] = s1;
    send_beat(segs);
  endfunction

  function automatic void idle(int cycles);
    item_t it;
    it.reset = 1'b0;
    it.valid = 1'b0;
    for (int s = 0; s < SEGMENTS; s++) begin
      it.seg[s] = seg_idle();
    end
    for (int i = 0; i < cycles; i++) begin
      stim_q.push_back(it);
    end
  endfunction

  function automatic void push_reset(int cycles);
    item_t it;
    it.reset  = 1'b1;
    it.valid  = 1'b1;
    it.seg[0] = seg_make(1'b1, 1'b0, 0);
    for (int s = 1; s < SEGMENTS; s++) begin
      it.seg[s] = seg_idle();
    end
    for (int i = 0; i < cycles; i++) begin
      stim_q.push_back(it);
    end
  endfunction

  // a last count of 128 is sent as 0, 128 or above, which the block reads as 128
  function automatic void add_packet(int len, bit no_end = 1'b0);
    int nseg = (len + SEG_BYTES - 1) / SEG_BYTES;
    for (int i = 0; i < nseg; i++) begin
      bit last = (i == nseg - 1) && !no_end;
      int count = len - (nseg - 1) * SEG_BYTES;
      if (last && count == SEG_BYTES) begin
        case ($urandom_range(0, 3))
          0: count = 0;
          1: count = $urandom_range(129, 255);
          default: count = SEG_BYTES;
        endcase
      end
      seg_stream.push_back(seg_make(i == 0, last, count));
    end
  endfunction

  function automatic void align_segment(int segment);
    while (seg_stream.size() % SEGMENTS != segment) begin
      seg_stream.push_back(seg_idle());
    end
  endfunction

  // with four segments the next start goes to any segment, with two to segment 1
  function automatic void align_random();
    if (SEGMENTS == 2) begin
      align_segment(LAST);
    end else begin
      align_segment($urandom_range(0, LAST));
    end
  endfunction

  function automatic int draw_length();
    case ($urandom_range(0, 9))
      0, 1: return $urandom_range(64, 256);
      2, 3, 4: return $urandom_range(257, 512);
      5, 6: return $urandom_range(513, 1500);
      7: return $urandom_range(1501, 9216);
      8: return 256 + SEG_BYTES * $urandom_range(0, 2) + $urandom_range(0, 1);
      default: return $urandom_range(64, 700);
    endcase
  endfunction

  function automatic void send_stream_beat();
    seg_t segs[SEGMENTS];
    for (int s = 0; s < SEGMENTS; s++) begin
      segs[s] = (seg_stream.size() != 0) ? seg_stream.pop_front() : seg_idle();
    end
    send_beat(segs);
  endfunction

  // cut the segment stream into beats with idle cycles between them
  function automatic void flush_stream(int gap_percent, int max_gap, int expire_percent = 0);
    while (seg_stream.size() != 0) begin
      send_stream_beat();
      if ($urandom_range(0, 99) < expire_percent) begin
        idle(HOLD + $urandom_range(0, 3));
      end else if ($urandom_range(0, 99) < gap_percent) begin
        idle($urandom_range(1, max_gap));
      end
    end
  endfunction

  // packets in admission order, from the model
  typedef struct {
    int                    entry;
    int                    seg;
    int                    pair;
    bit                    full;
    logic [DEEP_IDX_W-1:0] index;
    longint                admitted;
    int                    first_complete;
  } packet_t;

  packet_t packets[$];

  // read requests, one per advancing cycle and deep capture, keyed by cycle and pair

  typedef struct {
    int packet;
    int offset;
    bit poll;
  } read_plan_t;

  typedef struct {
    bit                    valid;
    bit                    adv;
    bit                    read;
    logic [DEEP_IDX_W-1:0] index;
    read_plan_t            plan;
    bit                    planned;
  } drive_t;

  read_plan_t read_plan[longint];
  longint     adv_count;
  drive_t     drive_next[PASS_LANES];
  drive_t     drive_prev[PASS_LANES];
  int         random_read_percent = 0;

  function automatic longint plan_key(longint at, int pair);
    return at * PASS_LANES + pair;
  endfunction

  always @(negedge clk) begin
    item_t it;
    bit adv;
    if (stim_q.size() != 0) begin
      it = stim_q.pop_front();
    end else begin
      it.reset = 1'b0;
      it.valid = 1'b0;
      for (int s = 0; s < SEGMENTS; s++) begin
        it.seg[s] = seg_idle();
      end
    end
    rst_n <= !it.reset;
    s_axis_tvalid <= it.valid;
    for (int s = 0; s < SEGMENTS; s++) begin
      s_axis_tdata[s*SEG_W+:SEG_W] <= it.seg[s].data;
      s_axis_tsop[s] <= it.seg[s].sop;
      s_axis_teop[s] <= it.seg[s].eop;
      s_axis_tcount[s*SEG_COUNT_W+:SEG_COUNT_W] <= SEG_COUNT_W'(it.seg[s].count);
      s_axis_terr[s] <= 1'($urandom);
      s_axis_tport[s*PORT_W+:PORT_W] <= PORT_W'($urandom);
    end

    case (adv_mode)
      ADV_HIGH: adv = 1'b1;
      ADV_LOW:  adv = 1'b0;
      default:  adv = ($urandom_range(0, 99) < adv_percent);
    endcase
    advance <= adv;

    // a request in a frozen cycle must be ignored, so frozen cycles carry noise
    for (int p = 0; p < PASS_LANES; p++) begin
      automatic longint key = plan_key(adv_count, p);
      drive_next[p] = '{default: 0};
      drive_next[p].valid = 1'b1;
      drive_next[p].adv = adv;
      if (adv && read_plan.exists(key)) begin
        drive_next[p].read = 1'b1;
        drive_next[p].plan = read_plan[key];
        drive_next[p].planned = 1'b1;
        drive_next[p].index = packets[drive_next[p].plan.packet].index;
        read_plan.delete(key);
      end else if (!adv || $urandom_range(0, 99) < random_read_percent) begin
        drive_next[p].read  = 1'($urandom);
        drive_next[p].index = DEEP_IDX_W'($urandom);
      end
      read_req[p]   <= drive_next[p].read;
      read_index[p] <= drive_next[p].index;
    end
  end

  // reference model of the normalisation rules, on the beats written to the fifo

  typedef struct {
    logic [BEAT_W-1:0]                    data;
    logic [SEGMENTS-1:0]                  sop;
    logic [SEGMENTS-1:0]                  eop;
    logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] count;
    logic [SEGMENTS-1:0]                  trunc;
  } entry_t;

  typedef enum int {
    M_IDLE,
    M_OPEN,
    M_DROP
  } mstate_e;

  entry_t  entries   [$];
  int      popped;
  int      admitted;
  int      full_heads;
  int      full_total;
  mstate_e mstate;
  longint  cycle;
  longint  last_arrival;
  int      exp_dropped;
  int      exp_truncated;
  bit      count_full;
  item_t   pending;
  int      errors;

  function automatic int count_norm(int count);
    return (count == 0 || count > SEG_BYTES) ? SEG_BYTES : count;
  endfunction

  function automatic void close_newest();
    int n = entries.size() - 1;
    entries[n].eop[LAST] = 1'b1;
    entries[n].trunc[LAST] = 1'b1;
    entries[n].count[LAST] = SEG_COUNT_W'(SEG_BYTES);
    exp_truncated++;
  endfunction

  // the level is exact only from a drained fifo with the pipeline frozen
  function automatic bit model_full();
    int level = entries.size() - popped;
    if (!count_full && level >= DEPTH - 4) begin
      $display("[%0t] ERROR: fifo near full outside an overflow case (level %0d)", $time, level);
      errors++;
    end
    return level >= DEPTH;
  endfunction

  // owners: 0 none, 1 the open packet, 2 a dropped remainder, 3+s a start
  function automatic void model_beat(item_t it);
    int owner[SEGMENTS];
    int cur;
    bit kept_any = 1'b0;
    bit belongs_any = 1'b0;
    int starts = 0;
    entry_t e;

    cur = (mstate == M_OPEN) ? 1 : (mstate == M_DROP) ? 2 : 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (it.seg[s].sop) begin
        cur = 3 + s;
        starts++;
      end
      owner[s] = cur;
      belongs_any |= (cur != 0);
      kept_any |= (cur == 1 || cur >= 3);
      if (cur != 0 && it.seg[s].eop) begin
        cur = 0;
      end
    end

    if (!belongs_any) begin
      return;
    end
    if (!kept_any) begin
      mstate = (cur == 0) ? M_IDLE : M_DROP;
      return;
    end

    // full fifo: the open packet ends at its last written segment, starts are lost
    if (model_full()) begin
      if (mstate == M_OPEN) begin
        close_newest();
      end
      exp_dropped += starts;
      mstate = (cur == 0) ? M_IDLE : M_DROP;
      return;
    end

    // a start ends the open packet
    if (it.seg[0].sop && mstate == M_OPEN) begin
      close_newest();
    end

    e = '{default: '0};
    for (int s = 0; s < SEGMENTS; s++) begin
      e.data[s*SEG_W+:SEG_W] = it.seg[s].data;
      if (owner[s] == 1 || owner[s] >= 3) begin
        e.sop[s] = it.seg[s].sop;
        if (it.seg[s].eop) begin
          e.eop[s]   = 1'b1;
          e.count[s] = SEG_COUNT_W'(count_norm(it.seg[s].count));
        end
      end
    end
    for (int s = 1; s < SEGMENTS; s++) begin
      if (it.seg[s].sop && (owner[s-1] == 1 || owner[s-1] >= 3) && !it.seg[s-1].eop) begin
        e.eop[s-1]   = 1'b1;
        e.trunc[s-1] = 1'b1;
        e.count[s-1] = SEG_COUNT_W'(SEG_BYTES);
        exp_truncated++;
      end
    end

    entries.push_back(e);
    for (int s = 0; s < SEGMENTS; s++) begin
      if (e.sop[s]) begin
        packet_t p;
        p = '{default: 0};
        p.entry = entries.size() - 1;
        p.seg = s;
        p.pair = s / 2;
        p.first_complete = -1;
        packets.push_back(p);
      end
    end
    mstate = (cur == 0) ? M_IDLE : (cur == 2) ? M_DROP : M_OPEN;
    last_arrival = cycle;
  endfunction

  // the wait expires on the cycles of the port, frozen or not
  function automatic void model_idle();
    if (mstate == M_OPEN && cycle - last_arrival >= longint'(HOLD)) begin
      close_newest();
      mstate = M_DROP;
    end
  endfunction

  // expected entry of a packet, from its bytes 256 to 511 as the block keeps them
  typedef struct {
    logic [DEEP_W-1:0] data;
    int                count;
    bit                ended;
    bit                trunc;
    bit                full;
    bit                final_state;
  } deep_t;

  function automatic deep_t deep_expect(int p);
    deep_t d;
    int first = SEGMENTS * packets[p].entry + packets[p].seg;
    d = '{default: 0};
    d.full = 1'b1;
    d.final_state = 1'b1;
    for (int n = 0; n < 4; n++) begin
      int e = (first + n) / SEGMENTS;
      int s = (first + n) % SEGMENTS;
      bit last;
      int len;
      if (e >= entries.size()) begin
        d.final_state = 1'b0;
        return d;
      end
      last = entries[e].eop[s];
      len  = last ? int'(entries[e].count[s]) : SEG_BYTES;
      if (n >= 2) begin
        for (int b = 0; b < len; b++) begin
          d.data[(d.count+b)*8+:8] = entries[e].data[s*SEG_W+b*8+:8];
        end
        d.count += len;
      end
      if (last) begin
        if (n < 2) begin
          d.full = 1'b0;
        end else begin
          d.ended = 1'b1;
          d.trunc = entries[e].trunc[s];
        end
        return d;
      end
      // an open packet can still be closed on the last segment of the newest entry
      if (n >= 2 && e == entries.size() - 1 && s == LAST && mstate == M_OPEN) begin
        d.final_state = 1'b0;
      end
    end
    return d;
  endfunction

  // read scheduling

  int reads_checked;
  int reads_at_bound;
  int reads_at_live;
  int reads_frozen;
  int reads_skipped;
  int deep_ended;
  int deep_trunc;
  int deep_zero_half;
  int deep_whole;
  int poll_worst;
  bit poll_admissions;

  function automatic void plan_read(int p, longint admitted_at);
    int offset;
    int tries = 0;
    int pair = packets[p].pair;
    case ($urandom_range(0, 3))
      0: offset = BOUND;
      1: offset = LIVE;
      default: offset = $urandom_range(BOUND, LIVE);
    endcase
    while (read_plan.exists(plan_key(admitted_at + offset, pair)) && tries <= LIVE - BOUND) begin
      offset = (offset == LIVE) ? BOUND : offset + 1;
      tries++;
    end
    if (read_plan.exists(plan_key(admitted_at + offset, pair))) begin
      reads_skipped++;
      return;
    end
    read_plan[plan_key(admitted_at+offset, pair)] = '{packet: p, offset: offset, poll: 1'b0};
  endfunction

  // every offset from the allocation cycle on, to find the first complete read
  function automatic void plan_poll(int p, longint admitted_at);
    for (int offset = 1; offset <= LIVE; offset++) begin
      read_plan[plan_key(admitted_at+offset, packets[p].pair)] =
          '{packet: p, offset: offset, poll: 1'b1};
    end
  endfunction

  function automatic void check_read(read_plan_t plan);
    deep_t want;
    bit same;
    int pair = packets[plan.packet].pair;
    want = deep_expect(plan.packet);
    same = (port_data[pair] === want.data) && (int'(port_count[pair]) == want.count) &&
        (port_ended[pair] === want.ended) && (port_trunc[pair] === want.trunc);
    if (plan.poll && same && want.final_state && packets[plan.packet].first_complete < 0) begin
      packets[plan.packet].first_complete = plan.offset;
      if (plan.offset > poll_worst) begin
        poll_worst = plan.offset;
      end
    end
    if (plan.offset < BOUND) begin
      return;
    end
    if (!want.final_state) begin
      $display("[%0t] ERROR: packet %0d read at offset %0d before its deep bytes are final",
               $time, plan.packet, plan.offset);
      errors++;
      return;
    end
    reads_checked++;
    reads_at_bound += int'(plan.offset == BOUND);
    reads_at_live += int'(plan.offset == LIVE);
    if (!plan.poll) begin
      deep_ended += int'(want.ended);
      deep_trunc += int'(want.trunc);
      deep_zero_half += int'(want.ended && want.count <= SEG_BYTES);
      deep_whole += int'(want.count == DEEP_BYTES);
    end
    if (!same) begin
      $display("[%0t] ERROR: packet %0d entry %0d at offset %0d: count %0d/%0d ended %0b/%0b trunc %0b/%0b data %0s",
               $time, plan.packet, packets[plan.packet].index, plan.offset, port_count[pair],
               want.count, port_ended[pair], want.ended, port_trunc[pair], want.trunc,
               (port_data[pair] === want.data) ? "same" : "differs");
      errors++;
    end
  endfunction

  // heads in admission order, per lane
  int head_q[SEGMENTS][$];
  int full_by_pair[PASS_LANES];
  int full_total_by_pair[PASS_LANES];

  function automatic void check_head(int s, head_t h);
    int p;
    if (!h.valid) begin
      return;
    end
    if (head_q[s].size() == 0) begin
      $display("[%0t] ERROR: head %0d with no admission", $time, s);
      errors++;
      return;
    end
    p = head_q[s].pop_front();
    if (h.full !== packets[p].full || (h.full && h.deep_index !== packets[p].index)) begin
      $display("[%0t] ERROR: head %0d of packet %0d: full %0b/%0b index %0d/%0d", $time, s, p,
               h.full, packets[p].full, h.deep_index, packets[p].index);
      errors++;
    end
  endfunction

  // entry drawn for a packet at its admission
  function automatic void admit_packet(int s, longint now);
    int p = admitted;
    deep_t d;
    if (p >= packets.size() || packets[p].entry != popped || packets[p].seg != s) begin
      $display("[%0t] ERROR: admission in segment %0d of beat %0d not in the model", $time, s,
               popped);
      errors++;
      return;
    end
    admitted++;
    d = deep_expect(p);
    packets[p].full = d.full;
    packets[p].admitted = now;
    head_q[s].push_back(p);
    if (d.full) begin
      packets[p].index = DEEP_IDX_W'(full_by_pair[packets[p].pair] % DEEP_ENTRIES);
      full_by_pair[packets[p].pair]++;
      full_total_by_pair[packets[p].pair]++;
      full_heads++;
      full_total++;
      if (poll_admissions) begin
        plan_poll(p, now);
      end else begin
        plan_read(p, now);
      end
    end
  endfunction

  // read port outputs held between reads
  logic [DEEP_W-1:0] held_data[PASS_LANES];
  logic [DEEP_LEN_W-1:0] held_count[PASS_LANES];
  logic held_ended[PASS_LANES];
  logic held_trunc[PASS_LANES];
  bit held_valid[PASS_LANES];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      pending.valid = 1'b0;
      entries.delete();
      packets.delete();
      read_plan.delete();
      for (int s = 0; s < LANES; s++) begin
        head_q[s].delete();
      end
      popped = 0;
      admitted = 0;
      full_heads = 0;
      mstate = M_IDLE;
      exp_dropped = 0;
      exp_truncated = 0;
      for (int p = 0; p < PASS_LANES; p++) begin
        full_by_pair[p] = 0;
        held_valid[p] = 1'b0;
        drive_prev[p].valid = 1'b0;
      end
    end else begin
      // empty never while the model holds a beat or an open packet
      if (empty && (entries.size() != popped || mstate != M_IDLE || pending.valid)) begin
        $display("[%0t] ERROR: empty with %0d beats in the fifo, state %0d, pending %0b", $time,
                 entries.size() - popped, mstate, pending.valid);
        errors++;
      end

      // read ports
      for (int p = 0; p < PASS_LANES; p++) begin
        if (drive_prev[p].valid && drive_prev[p].adv && drive_prev[p].read) begin
          if (drive_prev[p].planned) begin
            check_read(drive_prev[p].plan);
          end
          held_data[p]  = port_data[p];
          held_count[p] = port_count[p];
          held_ended[p] = port_ended[p];
          held_trunc[p] = port_trunc[p];
          held_valid[p] = 1'b1;
        end else begin
          if (drive_prev[p].valid && !drive_prev[p].adv && drive_prev[p].read) begin
            reads_frozen++;
          end
          if (held_valid[p] && (port_data[p] !== held_data[p] ||
                                port_count[p] !== held_count[p] ||
                                port_ended[p] !== held_ended[p] ||
                                port_trunc[p] !== held_trunc[p])) begin
            $display("[%0t] ERROR: read port %0d changed without an advancing read", $time, p);
            errors++;
          end
        end
        drive_prev[p] = drive_next[p];
      end

      if (advance) begin
        beat_t  b;
        longint now;
        now = adv_count;
        adv_count++;
        b = beat_if.beat;
        for (int s = 0; s < LANES; s++) begin
          check_head(s, lane_head[s]);
        end
        if (admit !== (b.valid ? b.sop : '0)) begin
          $display("[%0t] ERROR: admit %b with beat valid %b sop %b", $time, admit, b.valid,
                   b.sop);
          errors++;
        end
        if (b.valid) begin
          for (int s = 0; s < SEGMENTS; s++) begin
            if (b.sop[s]) begin
              admit_packet(s, now);
            end
          end
          popped++;
        end
      end

      // the rules act on each accepted beat one cycle after the port
      if (pending.valid) begin
        model_beat(pending);
      end else begin
        model_idle();
      end
      pending.valid = s_axis_tvalid && s_axis_tready;
      for (int s = 0; s < SEGMENTS; s++) begin
        pending.seg[s].data  = s_axis_tdata[s*SEG_W+:SEG_W];
        pending.seg[s].sop   = s_axis_tsop[s];
        pending.seg[s].eop   = s_axis_teop[s];
        pending.seg[s].count = int'(s_axis_tcount[s*SEG_COUNT_W+:SEG_COUNT_W]);
      end
    end
  end

  // test sequencing

  int passed = 0;
  int failed = 0;
  int errors_seen = 0;

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_sent();
    while (stim_q.size() != 0) begin
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  // drain with the pipeline running until every planned read is done, then compare
  task automatic finish(string name);
    // an end segment closes a packet left open or being dropped, and is stray otherwise
    send(seg_make(1'b0, 1'b1, 10), seg_idle());
    wait_sent();
    adv_mode = ADV_HIGH;
    run_cycles(HOLD + DEPTH + LIVE + 16);
    if (popped != entries.size() || admitted != packets.size()) begin
      $display("[%0t] ERROR: %0d beats written, %0d left, %0d packets, %0d admitted", $time,
               entries.size(), popped, packets.size(), admitted);
      errors++;
    end
    if (read_plan.size() != 0) begin
      $display("[%0t] ERROR: %0d reads never issued", $time, read_plan.size());
      errors++;
    end
    if (!empty) begin
      $display("[%0t] ERROR: not empty after the drain", $time);
      errors++;
    end
    if (rx_dropped != 32'(exp_dropped) || rx_truncated != 32'(exp_truncated)) begin
      $display("[%0t] ERROR: counters dropped %0d/%0d truncated %0d/%0d", $time, rx_dropped,
               exp_dropped, rx_truncated, exp_truncated);
      errors++;
    end
    if (errors == errors_seen) begin
      passed++;
      $display("PASS %s (packets %0d, full %0d, reads %0d)", name, packets.size(), full_heads,
               reads_checked);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    errors_seen = errors;
  endtask

  task automatic drain_idle();
    wait_sent();
    adv_mode = ADV_HIGH;
    run_cycles(HOLD + DEPTH + LIVE + 8);
  endtask

  task automatic reset_dut();
    push_reset(3);
    wait_sent();
  endtask

  // beats exactly the wait apart: the slowest way for deep bytes to leave the fifo
  task automatic t_bound(int segment, int len);
    string name;
    drain_idle();
    poll_admissions = 1'b1;
    align_segment(segment);
    add_packet(len);
    while (seg_stream.size() != 0) begin
      send_stream_beat();
      idle(HOLD - 1);
    end
    wait_sent();
    run_cycles(LIVE + 8);
    poll_admissions = 1'b0;
    $sformat(name, "slowest deep bytes, %0d bytes from segment %0d", len, segment);
    finish(name);
  endtask

  // truncations by a new start, by the wait and in one beat
  task automatic t_truncations();
    drain_idle();
    add_packet(700, 1'b1);
    add_packet(300);
    align_segment(LAST);
    add_packet(420, 1'b1);
    add_packet(90);
    add_packet(384, 1'b1);
    align_segment(LAST);
    add_packet(257, 1'b1);
    add_packet(1000);
    flush_stream(50, HOLD - 1);
    // the wait closes packets in their first and second deep segment
    for (int i = 0; i < 8; i++) begin
      if (i % 2 == 1) begin
        align_segment(LAST);
      end
      add_packet(SEG_BYTES * (3 + (i / 2) % 2) - $urandom_range(0, 60), 1'b1);
      flush_stream(0, 1);
      idle(HOLD + 2);
    end
    finish("truncation by a new start and by the wait");
  endtask

  // fill the fifo while frozen, so that packets are cut inside their deep bytes
  task automatic t_overflow(int prime);
    string name;
    drain_idle();
    count_full = 1'b1;
    adv_mode   = ADV_LOW;
    for (int i = 0; i < prime; i++) begin
      send(seg_make(1'b1, 1'b1, 64), seg_make(1'b1, 1'b1, 100));
    end
    while (seg_stream.size() < SEGMENTS * (DEPTH - prime) + 40) begin
      if ($urandom_range(0, 1) == 1) begin
        align_segment(LAST);
      end
      add_packet($urandom_range(257, 900));
    end
    flush_stream(20, 3);
    wait_sent();
    run_cycles(5);
    adv_mode = ADV_HIGH;
    wait_sent();
    run_cycles(DEPTH + 8);
    count_full = 1'b0;
    $sformat(name, "overflow while frozen, prime %0d", prime);
    finish(name);
  endtask

  task automatic t_random(int packets_wanted, int percent, string name);
    drain_idle();
    adv_mode = ADV_RANDOM;
    adv_percent = percent;
    random_read_percent = 20;
    for (int i = 0; i < packets_wanted; i++) begin
      int kind = $urandom_range(0, 99);
      if (kind < 40) begin
        align_random();
      end
      if (kind < 5) begin
        add_packet($urandom_range(64, 900), 1'b1);
      end else begin
        add_packet(draw_length());
      end
      if (seg_stream.size() > 8) begin
        flush_stream(45, (kind % 3 == 0) ? HOLD - 1 : 3, (kind % 11 == 0) ? 2 : 0);
      end
    end
    flush_stream(45, 3);
    wait_sent();
    random_read_percent = 0;
    finish(name);
  endtask

  // back-to-back packets with the full flag at the highest rate, reads at the handover time
  task automatic t_dense(int packets_wanted, int shortest = 257, int longest = 384);
    string name;
    drain_idle();
    for (int i = 0; i < packets_wanted; i++) begin
      add_packet($urandom_range(shortest, longest));
    end
    flush_stream(0, 1);
    $sformat(name, "dense %0d- to %0d-byte packets, entries reused", shortest, longest);
    finish(name);
  endtask

  // a packet of three segments from segment 0 and a longer one from the last segment of the same
  // beat, so that both deep captures write and are read in the same cycles
  task automatic t_both_pairs(int beats, int percent);
    drain_idle();
    adv_mode = ADV_RANDOM;
    adv_percent = percent;
    for (int i = 0; i < beats; i++) begin
      align_segment(0);
      add_packet($urandom_range(257, SEG_BYTES * LAST));
      align_segment(LAST);
      add_packet($urandom_range(300, 600), ($urandom_range(0, 19) == 0));
      if (seg_stream.size() > 8) begin
        flush_stream(10, 2);
      end
    end
    flush_stream(10, 2);
    finish("deep bytes from segments 0 and 3 of one beat");
  endtask

  task automatic t_reset_mid_traffic();
    adv_mode = ADV_RANDOM;
    adv_percent = 80;
    for (int i = 0; i < 30; i++) begin
      add_packet(draw_length());
    end
    flush_stream(30, 3);
    run_cycles(60);
    stim_q.delete();
    seg_stream.delete();
    adv_mode = ADV_HIGH;
    push_reset(3);
    for (int i = 0; i < 40; i++) begin
      if (i % 3 == 0) begin
        align_segment(LAST);
      end
      add_packet($urandom_range(200, 1200));
    end
    flush_stream(30, HOLD - 1);
    finish("reset in mid-traffic");
  endtask

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST tb_deep_capture FAIL watchdog at cycle %0d", cycle);
    $finish;
  end

  initial begin
    int seed;
    int bound_segment_0;
    if ($value$plusargs("seed=%d", seed) && seed != 1) begin
      void'($urandom(seed));
    end
    errors = 0;
    cycle = 0;
    adv_count = 0;
    count_full = 1'b0;
    full_total = 0;
    poll_admissions = 1'b0;
    epoch_if.active = 1'b0;
    prof_if.root = '0;
    reset_dut();

    if (!empty) begin
      $display("FAIL not empty after reset");
      failed++;
    end

    if (SEGMENTS == 2) begin
      poll_worst = 0;
      t_bound(0, 600);
      bound_segment_0 = poll_worst;
      poll_worst = 0;
      t_bound(1, 700);
      t_bound(1, 400);
      $display("first complete read: offset %0d from segment 0, %0d from segment 1, bound %0d",
               bound_segment_0, poll_worst, BOUND);
      if (poll_worst != BOUND || bound_segment_0 != HOLD + 1) begin
        $display("FAIL the slowest packets do not reach the deep bound exactly");
        failed++;
      end
    end else begin
      // every start segment stays inside the bound of two segments per beat
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        poll_worst = 0;
        t_bound(segment, 700);
        t_bound(segment, 400);
        t_bound(segment, 1000);
        $display("first complete read: offset %0d from segment %0d, bound %0d", poll_worst,
                 segment, BOUND);
        if (poll_worst > BOUND || poll_worst == 0) begin
          $display("FAIL the slowest packets from segment %0d pass the deep bound", segment);
          failed++;
        end
      end
    end

    t_truncations();
    t_dense(300);
    if (SEGMENTS > 2) begin
      t_dense(400, 300, 600);
      t_both_pairs(300, 100);
      t_both_pairs(300, 80);
    end
    for (int prime = 0; prime < 3; prime++) begin
      t_overflow(prime);
    end
    t_random(1500, 85, "random packets under random stalls");
    t_random(1500, 97, "random packets, few stalls");
    t_reset_mid_traffic();

    $display("reads %0d (at the bound %0d, at the handover time %0d, skipped %0d, frozen %0d)",
             reads_checked, reads_at_bound, reads_at_live, reads_skipped, reads_frozen);
    $display("entries with the end %0d, truncated %0d, zeroed second half %0d, all 256 bytes %0d",
             deep_ended, deep_trunc, deep_zero_half, deep_whole);
    $display("tb_deep_capture: %0d passed, %0d failed", passed, failed);
    for (int p = 0; p < PASS_LANES; p++) begin
      $display("deep capture %0d: %0d entries taken", p, full_total_by_pair[p]);
      if (full_total_by_pair[p] <= DEEP_ENTRIES) begin
        $display("FAIL deep capture %0d never reused an entry", p);
        failed++;
      end
    end
    if (failed == 0 && errors == 0 && deep_trunc != 0 && deep_zero_half != 0 && full_total > DEEP_ENTRIES) begin
      $display("TEST tb_deep_capture PASS");
    end else begin
      $display("TEST tb_deep_capture FAIL %0d cases failed, %0d errors", failed, errors);
    end
    $finish;
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST tb_deep_capture FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
