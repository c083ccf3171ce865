module tb_ingress;
  import rpe_pkg::*;

  parameter int DEPTH = rpe_pkg::DEFAULT_SKID_DEPTH;
  parameter int HOLD = rpe_pkg::DEFAULT_HOLD_WAIT;
  localparam int SEG_W = SEG_BYTES * 8;
  localparam int LAST = SEGMENTS - 1;
  localparam int WATCHDOG_CYCLES = 2_000_000;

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
  logic [                    31:0] rx_dropped;
  logic [                    31:0] rx_truncated;
  logic [                    31:0] rx_stray;
  logic                            empty;

  rpe_beat_if beat_if ();
  rpe_head_if head_if [LANES] ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_deep_if deep_if [PASS_LANES] ();

  head_t lane_head[LANES];

  for (genvar s = 0; s < LANES; s++) begin : g_lane
    assign lane_head[s] = head_if[s].head;
  end

  for (genvar p = 0; p < PASS_LANES; p++) begin : g_deep
    assign deep_if[p].read  = 1'b0;
    assign deep_if[p].index = '0;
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
    bit               err;
    int               port;
    logic [SEG_W-1:0] data;
  } seg_t;

  typedef struct {
    bit   reset;
    bit   valid;
    seg_t seg[SEGMENTS];
  } item_t;

  item_t stim_q[$];

  typedef enum int {
    ADV_HIGH,
    ADV_LOW,
    ADV_RANDOM
  } adv_mode_e;

  adv_mode_e adv_mode = ADV_HIGH;
  int adv_percent = 100;
  int epoch_flip_percent = 0;

  function automatic logic [SEG_W-1:0] random_data();
    logic [SEG_W-1:0] d;
    for (int w = 0; w < SEG_W / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  // fields that are meaningless for a segment carry noise
  function automatic seg_t seg_any(bit sop, bit eop, int count, bit err, int port);
    seg_t s;
    s.sop   = sop;
    s.eop   = eop;
    s.count = eop ? count : $urandom_range(0, 255);
    s.err   = eop ? err : 1'($urandom);
    s.port  = sop ? port : $urandom_range(0, PORTS - 1);
    s.data  = random_data();
    return s;
  endfunction

  function automatic seg_t seg_idle();
    return seg_any(1'b0, 1'b0, 0, 1'b0, 0);
  endfunction

  function automatic seg_t seg_start(int port);
    return seg_any(1'b1, 1'b0, 0, 1'b0, port);
  endfunction

  function automatic seg_t seg_mid();
    return seg_any(1'b0, 1'b0, 0, 1'b0, 0);
  endfunction

  function automatic seg_t seg_end(int count, bit err = 1'b0);
    return seg_any(1'b0, 1'b1, count, err, 0);
  endfunction

  function automatic seg_t seg_single(int port, int count, bit err = 1'b0);
    return seg_any(1'b1, 1'b1, count, err, port);
  endfunction

  function automatic void send_beat(seg_t segs[SEGMENTS]);
    item_t it;
    it.reset = 1'b0;
    it.valid = 1'b1;
    it.seg   = segs;
    stim_q.push_back(it);
  endfunction

  // the directed cases are written for two segments, and with four their segment 1 moves to the
  // last segment, so that its starts test the look-ahead and the hold wait there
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

  // beats offered in reset and in the release cycle must not be taken
  function automatic void push_reset(int cycles);
    item_t it;
    it.reset = 1'b1;
    it.valid = 1'b1;
    for (int s = 0; s < SEGMENTS; s++) begin
      it.seg[s] = seg_single(1 + s, 64);
    end
    for (int i = 0; i < cycles; i++) begin
      stim_q.push_back(it);
    end
  endfunction

  // segments of a packet of len bytes; a last count of 128 is sent as 0, 128 or above
  seg_t seg_stream[$];

  function automatic void add_packet(int len, int port, bit err = 1'b0, bit no_end = 1'b0);
    int nseg = (len + SEG_BYTES - 1) / SEG_BYTES;
    for (int i = 0; i < nseg; i++) begin
      bit last = (i == nseg - 1) && !no_end;
      int count = len - (nseg - 1) * SEG_BYTES;
      if (last && count == SEG_BYTES) begin
        case ($urandom_range(
            0, 3
        ))
          0: count = 0;
          1: count = $urandom_range(129, 255);
          default: count = SEG_BYTES;
        endcase
      end
      seg_stream.push_back(seg_any(i == 0, last, count, err, port));
    end
  endfunction

  function automatic void add_idle_segment();
    seg_t s = seg_idle();
    if ($urandom_range(0, 3) == 0) begin
      s.eop = 1'b1;
    end
    seg_stream.push_back(s);
  endfunction

  // cut the segment stream into beats with idle cycles between them
  function automatic void flush_stream(int gap_percent, int max_gap);
    while (seg_stream.size() != 0) begin
      seg_t segs[SEGMENTS];
      for (int s = 0; s < SEGMENTS; s++) begin
        segs[s] = (seg_stream.size() != 0) ? seg_stream.pop_front() : seg_idle();
      end
      send_beat(segs);
      if ($urandom_range(0, 99) < gap_percent) begin
        idle($urandom_range(1, max_gap));
      end
    end
  endfunction

  always @(negedge clk) begin
    item_t it;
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
      s_axis_terr[s] <= it.seg[s].err;
      s_axis_tport[s*PORT_W+:PORT_W] <= PORT_W'(it.seg[s].port);
    end

    case (adv_mode)
      ADV_HIGH: advance <= 1'b1;
      ADV_LOW:  advance <= 1'b0;
      default:  advance <= ($urandom_range(0, 99) < adv_percent);
    endcase

    if ($urandom_range(0, 99) < epoch_flip_percent) begin
      epoch_if.active <= !epoch_if.active;
    end
  end

  // reference model of the normalisation rules

  typedef struct {
    logic [BEAT_W-1:0]                    data;
    logic [SEGMENTS-1:0]                  sop;
    logic [SEGMENTS-1:0]                  eop;
    logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] count;
    logic [SEGMENTS-1:0]                  mac_err;
    logic [SEGMENTS-1:0][PORT_W-1:0]      port;
    logic [SEGMENTS-1:0]                  trunc;
    bit                                   expired;
  } entry_t;

  typedef enum int {
    M_IDLE,
    M_OPEN,
    M_DROP
  } mstate_e;

  entry_t  entries       [$];
  int      popped;
  mstate_e mstate;
  longint  cycle;
  longint  last_arrival;
  int      exp_dropped;
  int      exp_truncated;
  int      exp_stray;
  typedef enum int {
    FULL_NEVER,
    FULL_COUNT,
    FULL_FIFO
  } full_mode_e;

  // FULL_COUNT: frozen from empty, the level is beats written less beats seen leaving.
  // FULL_FIFO: random stalls make the level depend on read timing, so the stress test
  // takes the full condition from the fifo level and checks everything else
  full_mode_e full_mode;
  bit         fifo_full_seen;
  item_t      pending;
  int         errors;
  int         peeks;

  function automatic int count_norm(int count);
    return (count == 0 || count > SEG_BYTES) ? SEG_BYTES : count;
  endfunction

  function automatic void close_newest(bit expired);
    int n = entries.size() - 1;
    entries[n].eop[LAST] = 1'b1;
    entries[n].trunc[LAST] = 1'b1;
    entries[n].count[LAST] = SEG_COUNT_W'(SEG_BYTES);
    entries[n].mac_err[LAST] = 1'b0;
    entries[n].expired = expired;
    exp_truncated++;
  endfunction

  function automatic bit model_full();
    int level = entries.size() - popped;
    if (full_mode == FULL_FIFO) begin
      return fifo_full_seen;
    end
    if (full_mode == FULL_NEVER && level >= DEPTH - 4) begin
      $display("[%0t] ERROR: fifo near full outside an overflow test (level %0d)", $time, level);
      errors++;
    end
    return level >= DEPTH;
  endfunction

  // owners: 0 none, 1 the packet open before the beat, 2 a dropped remainder, 3+s a start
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
      if (cur != 0) begin
        belongs_any = 1'b1;
      end
      if (cur == 1 || cur >= 3) begin
        kept_any = 1'b1;
      end
      if (cur != 0 && it.seg[s].eop) begin
        cur = 0;
      end
    end

    // rule 1
    if (!belongs_any) begin
      exp_stray++;
      return;
    end

    // only the remainder of a dropped packet
    if (!kept_any) begin
      mstate = (cur == 0) ? M_IDLE : M_DROP;
      return;
    end

    // rule 3
    if (model_full()) begin
      if (mstate == M_OPEN) begin
        close_newest(1'b0);
      end
      exp_dropped += starts;
      mstate = (cur == 0) ? M_IDLE : M_DROP;
      return;
    end

    // rule 2 on the previous entry
    if (it.seg[0].sop && mstate == M_OPEN) begin
      close_newest(1'b0);
    end

    e = '{default: '0};
    for (int s = 0; s < SEGMENTS; s++) begin
      e.data[s*SEG_W+:SEG_W] = it.seg[s].data;
      if (owner[s] == 1 || owner[s] >= 3) begin
        e.sop[s] = it.seg[s].sop;
        if (it.seg[s].sop) begin
          e.port[s] = PORT_W'(it.seg[s].port);
        end
        if (it.seg[s].eop) begin
          e.eop[s] = 1'b1;
          e.count[s] = SEG_COUNT_W'(count_norm(it.seg[s].count));
          e.mac_err[s] = it.seg[s].err;
        end
      end
    end

    // rule 2 inside the beat
    for (int s = 1; s < SEGMENTS; s++) begin
      if (it.seg[s].sop && (owner[s-1] == 1 || owner[s-1] >= 3) && !it.seg[s-1].eop) begin
        e.eop[s-1] = 1'b1;
        e.trunc[s-1] = 1'b1;
        e.count[s-1] = SEG_COUNT_W'(SEG_BYTES);
        e.mac_err[s-1] = 1'b0;
        exp_truncated++;
      end
    end

    entries.push_back(e);
    mstate = (cur == 0) ? M_IDLE : (cur == 2) ? M_DROP : M_OPEN;
    last_arrival = cycle;
  endfunction

  // rule 4
  function automatic void model_idle();
    if (mstate == M_OPEN && cycle - last_arrival >= longint'(HOLD)) begin
      close_newest(1'b1);
      mstate = M_DROP;
    end
  endfunction

  // expected heads

  typedef struct {
    bit valid;
    int entry;
    bit epoch;
  } admission_t;

  int heads_checked[SEGMENTS];
  int heads_gap;
  int heads_full;
  int heads_trunc;
  int heads_miss;
  int heads_parity;
  int deep_next[PASS_LANES];

  admission_t adm_d1[SEGMENTS];
  admission_t adm_d2[SEGMENTS];

  function automatic head_t expect_head(int idx, int s, bit epoch);
    head_t h;
    entry_t e = entries[idx];
    logic [SEG_W-1:0] first_data;
    logic [SEG_W-1:0] second_data = '0;
    int len;
    bit end_in;
    bit trunc;
    bit err;
    logic [WINDOW_W-1:0] window;
    bit [ROOTS-1:0] match;

    h = '0;
    first_data = e.data[s*SEG_W+:SEG_W];
    if (e.eop[s]) begin
      len = int'(e.count[s]);
      end_in = 1'b1;
      trunc = e.trunc[s];
      err = e.mac_err[s];
    end else begin
      entry_t n;
      int ns;
      if (s < LAST) begin
        n  = e;
        ns = s + 1;
      end else begin
        if (idx + 1 >= entries.size()) begin
          $display("[%0t] ERROR: head of entry %0d released before its next beat", $time, idx);
          errors++;
          return h;
        end
        n  = entries[idx+1];
        ns = 0;
      end
      second_data = n.data[ns*SEG_W+:SEG_W];
      if (n.eop[ns]) begin
        len = SEG_BYTES + int'(n.count[ns]);
        end_in = 1'b1;
        trunc = n.trunc[ns];
        err = n.mac_err[ns];
      end else begin
        len = WINDOW_BYTES;
        end_in = 1'b0;
        trunc = 1'b0;
        err = 1'b0;
      end
    end

    window = {second_data, first_data};
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      if (b >= len) begin
        window[b*8+:8] = 8'h00;
      end
    end

    h.valid = 1'b1;
    h.window = window;
    h.win_len = WIN_LEN_W'(len);
    h.whole = end_in && !trunc;
    h.full = !end_in;
    h.trunc = end_in && trunc;
    h.gap = (s == LAST) && e.eop[s] && e.expired;
    h.mac_err = end_in && err;
    h.port = e.port[s];
    h.epoch = epoch;

    // every head takes the next entry of its pair's deep capture, and only one with the full flag
    // uses it up
    h.deep_index = DEEP_IDX_W'(deep_next[s/2]);

    // root table
    for (int i = 0; i < ROOTS; i++) begin
      match[i] = prof_if.root[i].tag.member[epoch] && prof_if.root[i].entry.port_set[h.port];
    end
    h.root_hit = 1'b0;
    for (int i = 0; i < ROOTS; i++) begin
      if (match[i] && !h.root_hit) begin
        h.root_hit = 1'b1;
        h.root = prof_if.root[i].entry;
      end
    end
    for (int i = 0; i < ROOTS; i++) begin
      root_store_t r = prof_if.root[i];
      if (r.tag.member[epoch] || r.tag.member_check[epoch]) begin
        if (((^r.entry) != r.tag.parity || r.tag.member != r.tag.member_check) &&
            !h.root_parity_err) begin
          h.root_parity_err = 1'b1;
          h.root_par_index  = ROOT_IDX_W'(i);
        end
      end
    end
    return h;
  endfunction

  function automatic void check_head(int s, head_t got, admission_t a);
    head_t want;
    if (got.valid != a.valid) begin
      $display("[%0t] ERROR: head %0d valid %0b, expected %0b", $time, s, got.valid, a.valid);
      errors++;
      return;
    end
    if (!a.valid) begin
      return;
    end
    want = expect_head(a.entry, s, a.epoch);
    if (want.full) begin
      deep_next[s/2] = (deep_next[s/2] + 1) % DEEP_ENTRIES;
    end
    heads_checked[s]++;
    heads_gap += int'(want.gap);
    heads_full += int'(want.full);
    heads_trunc += int'(want.trunc);
    heads_miss += int'(!want.root_hit);
    heads_parity += int'(want.root_parity_err);
    if (!want.root_hit) begin
      want.root = got.root;
    end
    if (got !== want) begin
      $display("[%0t] ERROR: head %0d of entry %0d differs", $time, s, a.entry);
      $display("  len %0d/%0d whole %0b/%0b full %0b/%0b trunc %0b/%0b gap %0b/%0b err %0b/%0b",
               got.win_len, want.win_len, got.whole, want.whole, got.full, want.full, got.trunc,
               want.trunc, got.gap, want.gap, got.mac_err, want.mac_err);
      $display("  port %0d/%0d epoch %0b/%0b hit %0b/%0b perr %0b/%0b window %0s", got.port,
               want.port, got.epoch, want.epoch, got.root_hit, want.root_hit, got.root_parity_err,
               want.root_parity_err, (got.window == want.window) ? "same" : "differs");
      errors++;
    end
  endfunction

  function automatic void check_beat(beat_t b);
    entry_t e;
    if (popped >= entries.size()) begin
      $display("[%0t] ERROR: beat out with nothing written", $time);
      errors++;
      return;
    end
    e = entries[popped];
    if (b.data !== e.data || b.sop !== e.sop || b.eop !== e.eop || b.count !== e.count ||
        b.mac_err !== e.mac_err || b.port !== e.port || b.trunc !== e.trunc) begin
      $display(
          "[%0t] ERROR: beat %0d differs: sop %b/%b eop %b/%b count %h/%h err %b/%b port %h/%h trunc %b/%b data %0s",
          $time, popped, b.sop, e.sop, b.eop, e.eop, b.count, e.count, b.mac_err, e.mac_err,
          b.port, e.port, b.trunc, e.trunc, (b.data === e.data) ? "same" : "differs");
      errors++;
    end
  endfunction

  // beats seen on the delay line entry, for throughput
  longint beat_cycles[$];

  bit rst_n_prev = 1'b0;

  always @(posedge clk) begin
    cycle++;
    // tready is low with rst_n low and in the cycle rst_n is first sampled high
    if (cycle > 1 && s_axis_tready !== (rst_n && rst_n_prev)) begin
      $display("[%0t] ERROR: tready %b with rst_n %b after %b", $time, s_axis_tready, rst_n,
               rst_n_prev);
      errors++;
    end
    rst_n_prev = rst_n;
    if (!rst_n) begin
      pending.valid = 1'b0;
      entries.delete();
      popped = 0;
      mstate = M_IDLE;
      exp_dropped = 0;
      exp_truncated = 0;
      exp_stray = 0;
      for (int p = 0; p < PASS_LANES; p++) begin
        deep_next[p] = 0;
      end
      for (int s = 0; s < SEGMENTS; s++) begin
        adm_d1[s] = '{default: 0};
        adm_d2[s] = '{default: 0};
      end
    end else begin
      if (advance) begin
        beat_t b;
        admission_t now[SEGMENTS];
        b = beat_if.beat;

        for (int s = 0; s < LANES; s++) begin
          check_head(s, lane_head[s], adm_d2[s]);
        end

        if (admit !== (b.valid ? b.sop : '0)) begin
          $display("[%0t] ERROR: admit %b with beat valid %b sop %b", $time, admit, b.valid, b.sop);
          errors++;
        end
        if (epoch_if.admit !== admit || epoch_if.admit_epoch !== epoch_if.active) begin
          $display("[%0t] ERROR: epoch admission pulse", $time);
          errors++;
        end

        for (int s = 0; s < SEGMENTS; s++) begin
          now[s].valid = b.valid && b.sop[s];
          now[s].entry = popped;
          now[s].epoch = epoch_if.active;
        end
        if (b.valid) begin
          check_beat(b);
          popped++;
          beat_cycles.push_back(cycle);
        end

        adm_d2 = adm_d1;
        adm_d1 = now;
      end else if (admit != '0) begin
        $display("[%0t] ERROR: admit while frozen", $time);
        errors++;
      end

      if (dut.rd_en && !dut.rd_pop) begin
        peeks++;
      end

      // the rules act on each accepted beat one cycle after the port
      fifo_full_seen = dut.full;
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
        pending.seg[s].err   = s_axis_terr[s];
        pending.seg[s].port  = int'(s_axis_tport[s*PORT_W+:PORT_W]);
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

  // drain with the pipeline running, then compare everything
  task automatic finish(string name);
    wait_sent();
    adv_mode = ADV_HIGH;
    run_cycles(HOLD + DEPTH + 16);
    if (popped != entries.size()) begin
      $display("[%0t] ERROR: %0d beats written, %0d left", $time, entries.size(), popped);
      errors++;
    end
    if (rx_dropped != 32'(exp_dropped) || rx_truncated != 32'(exp_truncated) ||
        rx_stray != 32'(exp_stray)) begin
      $display("[%0t] ERROR: counters dropped %0d/%0d truncated %0d/%0d stray %0d/%0d", $time,
               rx_dropped, exp_dropped, rx_truncated, exp_truncated, rx_stray, exp_stray);
      errors++;
    end
    if (errors == errors_seen) begin
      passed++;
      $display("PASS %s (beats %0d, dropped %0d, truncated %0d, stray %0d)", name, entries.size(),
               exp_dropped, exp_truncated, exp_stray);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    errors_seen = errors;
  endtask

  // the item after the release is the first cycle after rst_n is sampled high
  task automatic reset_dut();
    push_reset(3);
    send(seg_single(3, 64), seg_start(4));
    wait_sent();
  endtask

  // root table

  function automatic void set_root(int i, logic [PORTS-1:0] ports, logic [1:0] member,
                                   logic [1:0] check, bit bad_parity);
    root_store_t r;
    logic [$bits(root_entry_t)-1:0] image;
    for (int w = 0; w < ($bits(root_entry_t) + 31) / 32; w++) begin
      for (int b = 0; b < 32; b++) begin
        if (w * 32 + b < $bits(root_entry_t)) begin
          image[w*32+b] = 1'($urandom >> b);
        end
      end
    end
    r.entry = image;
    r.entry.port_set = ports;
    r.tag.member = member;
    r.tag.member_check = check;
    r.tag.parity = (^r.entry) ^ bad_parity;
    prof_if.root[i] = r;
  endfunction

  function automatic void load_roots(bit faulty);
    set_root(0, 16'h000f, 2'b01, 2'b01, 1'b0);
    set_root(1, 16'h00ff, 2'b01, 2'b01, 1'b0);
    set_root(2, 16'h0f00, 2'b11, 2'b11, 1'b0);
    set_root(3, 16'h00f0, 2'b10, 2'b10, 1'b0);
    set_root(4, 16'h000c, 2'b10, 2'b10, 1'b0);
    set_root(5, 16'h3000, 2'b00, 2'b00, 1'b1);
    set_root(6, 16'h1111, 2'b10, 2'b10, faulty);
    set_root(7, 16'h0001, 2'b00, {1'b0, faulty}, 1'b0);
  endfunction

  // directed cases

  task automatic t_stray();
    send(seg_idle(), seg_idle());
    idle(2);
    send(seg_single(1, 60), seg_idle());
    send(seg_end(20), seg_idle());  // an end outside a packet is idle
    send(seg_idle(), seg_single(2, 128));
    send(seg_idle(), seg_idle());
    send(seg_start(3), seg_end(5));
    send(seg_idle(), seg_idle());
    finish("rule 1, stray beats");
  endtask

  task automatic t_restart();
    // start in segment 0 while a packet is open
    send(seg_start(1), seg_mid());
    send(seg_mid(), seg_mid());
    send(seg_single(2, 64), seg_idle());
    // start in segment 1 while segment 0 continues
    send(seg_start(3), seg_mid());
    send(seg_mid(), seg_start(4));
    send(seg_end(100), seg_idle());
    // two truncations in one beat
    send(seg_idle(), seg_start(5));
    send(seg_start(6), seg_start(7));
    send(seg_end(1, 1'b1), seg_single(8, 0));
    // missing end, then a new start after idle cycles inside the wait
    send(seg_start(9), seg_mid());
    idle(5);
    send(seg_single(10, 30), seg_start(11));
    idle(HOLD - 1);
    send(seg_start(12), seg_end(200));
    finish("rule 2, start inside an open packet");
  endtask

  task automatic t_lookahead();
    // 200-byte segment 1 packets, beats t, t+1, t+2 in cycles 0, 2, 4
    send(seg_single(1, 64), seg_start(2));
    idle(1);
    send(seg_end(72), seg_start(3));
    idle(1);
    send(seg_end(72), seg_idle());
    idle(10);
    // end beats after longer gaps, then a longer packet
    send(seg_single(4, 64), seg_start(5));
    idle(1);
    send(seg_end(72), seg_start(6));
    idle(3);
    send(seg_end(72, 1'b1), seg_start(7));
    idle(2);
    send(seg_mid(), seg_mid());
    send(seg_end(128), seg_idle());
    finish("rule 4, segment 1 look-ahead with idle beats");
  endtask

  task automatic t_lookahead_stalled();
    adv_mode = ADV_RANDOM;
    adv_percent = 50;
    for (int i = 0; i < 40; i++) begin
      send(seg_end(72), seg_start(i % PORTS));
      idle($urandom_range(0, 3));
    end
    send(seg_end(72), seg_idle());
    finish("look-ahead under stalls");
    adv_percent = 100;
  endtask

  task automatic t_hold_wait();
    // next beat one cycle inside the wait continues the packet
    send(seg_single(1, 64), seg_start(2));
    idle(HOLD - 1);
    send(seg_end(40), seg_idle());
    idle(4);
    // next beat after the wait: head gap, remainder dropped, next start intact
    send(seg_single(3, 64), seg_start(4));
    idle(HOLD);
    send(seg_end(40), seg_start(5));
    send(seg_mid(), seg_end(17));
    idle(4);
    // segment 0 start released by the wait keeps both segments
    send(seg_start(6), seg_mid());
    idle(HOLD + 3);
    send(seg_mid(), seg_mid());
    send(seg_end(9), seg_idle());
    // expiry while frozen
    adv_mode = ADV_LOW;
    send(seg_idle(), seg_start(7));
    idle(HOLD + 2);
    send(seg_end(5), seg_single(8, 33));
    wait_sent();
    adv_mode = ADV_HIGH;
    // missing end, new start after the wait has expired
    send(seg_start(9), seg_end(128));
    send(seg_start(10), seg_mid());
    idle(HOLD + 5);
    send(seg_single(11, 77), seg_idle());
    finish("rule 4, hold wait expiry");
  endtask

  task automatic drain_idle();
    wait_sent();
    adv_mode = ADV_HIGH;
    run_cycles(HOLD + 8);
  endtask

  // fill the fifo while frozen, starting from prime entries so both parities are hit
  task automatic t_overflow(int prime, int variant);
    string name;
    drain_idle();
    full_mode = FULL_COUNT;
    adv_mode  = ADV_LOW;
    for (int i = 0; i < prime; i++) begin
      send(seg_single(1, 64), seg_single(2, 100));
    end
    case (variant)
      0: begin
        // open packet runs into the full fifo, its end arrives in a dropped beat
        send(seg_start(3), seg_mid());
        for (int i = 0; i < DEPTH; i++) begin
          send(seg_mid(), seg_mid());
        end
        send(seg_end(50), seg_idle());
      end
      1: begin
        // the dropping beat also starts a packet in segment 1
        send(seg_idle(), seg_start(3));
        for (int i = 0; i < DEPTH - prime - 1; i++) begin
          send(seg_mid(), seg_mid());
        end
        send(seg_mid(), seg_start(4));
        send(seg_mid(), seg_mid());
        send(seg_end(10), seg_idle());
      end
      2: begin
        // complete packets fill it, later starts are dropped whole
        for (int i = 0; i < DEPTH - prime; i++) begin
          send(seg_single(5, 64), seg_single(6, 64));
        end
        send(seg_single(7, 64), seg_start(8));
        send(seg_mid(), seg_end(3));
        send(seg_start(9), seg_idle());
        send(seg_end(1), seg_idle());
      end
      default: begin
        // a start in segment 0 while the open packet meets the full fifo
        send(seg_start(10), seg_mid());
        for (int i = 0; i < DEPTH - prime - 1; i++) begin
          send(seg_mid(), seg_mid());
        end
        send(seg_start(11), seg_end(20));
      end
    endcase
    wait_sent();
    run_cycles(5);
    adv_mode = ADV_HIGH;
    wait_sent();
    run_cycles(DEPTH + 8);
    full_mode = FULL_NEVER;
    // the next packet is intact
    send(seg_start(12), seg_end(90));
    send(seg_idle(), seg_single(13, 128));
    $sformat(name, "rule 3, overflow while frozen, prime %0d variant %0d", prime, variant);
    finish(name);
  endtask

  task automatic t_back_to_back();
    int n = 400;
    int first;
    bit gapless = 1'b1;
    drain_idle();
    beat_cycles.delete();
    for (int i = 0; i < n; i++) begin
      seg_t segs[SEGMENTS];
      for (int s = 0; s < SEGMENTS; s++) begin
        segs[s] = seg_single((i + s) % PORTS, 64);
      end
      send_beat(segs);
    end
    wait_sent();
    run_cycles(8);
    first = beat_cycles.size() - n;
    if (first < 0) begin
      gapless = 1'b0;
    end else begin
      for (int i = first + 1; i < beat_cycles.size(); i++) begin
        gapless &= (beat_cycles[i] == beat_cycles[i-1] + 1);
      end
    end
    if (!gapless) begin
      $display("[%0t] ERROR: back-to-back beats left the fifo with gaps", $time);
      errors++;
    end
    finish((SEGMENTS == 2) ? "back-to-back 64-byte frames, two per beat" :
                             "back-to-back 64-byte frames, four per beat");
  endtask

  task automatic t_segment1_stream();
    int n = 300;
    int first;
    bit gapless = 1'b1;
    drain_idle();
    beat_cycles.delete();
    send(seg_single(0, 64), seg_start(1));
    for (int i = 0; i < n - 2; i++) begin
      send(seg_end(128), seg_start(i % PORTS));
    end
    send(seg_end(64), seg_idle());
    wait_sent();
    run_cycles(8);
    first = beat_cycles.size() - n;
    if (first < 0) begin
      gapless = 1'b0;
    end else begin
      for (int i = first + 1; i < beat_cycles.size(); i++) begin
        gapless &= (beat_cycles[i] == beat_cycles[i-1] + 1);
      end
    end
    if (!gapless) begin
      $display("[%0t] ERROR: segment 1 stream left the fifo with gaps", $time);
      errors++;
    end
    finish("256-byte segment 1 packets at one beat per cycle");
  endtask

  task automatic t_random(int packets, int seed_salt);
    string name;
    drain_idle();
    adv_mode = ADV_RANDOM;
    adv_percent = 85;
    epoch_flip_percent = 5;
    for (int i = 0; i < packets; i++) begin
      int kind = $urandom_range(0, 99);
      if (kind < 8) begin
        add_idle_segment();
      end else if (kind < 14) begin
        add_packet($urandom_range(1, 700), $urandom_range(0, PORTS - 1), 1'($urandom), 1'b1);
      end else if (kind < 60) begin
        add_packet($urandom_range(1, 256), $urandom_range(0, PORTS - 1), 1'($urandom));
      end else begin
        add_packet($urandom_range(1, 1200), $urandom_range(0, PORTS - 1), 1'($urandom));
      end
      if (seg_stream.size() > 8) begin
        flush_stream(40, (kind % 7 == 0) ? HOLD + 2 : 3);
      end
    end
    flush_stream(40, 3);
    wait_sent();
    epoch_flip_percent = 0;
    $sformat(name, "random traffic %0d", seed_salt);
    finish(name);
  endtask

  task automatic t_random_overflow(int packets);
    drain_idle();
    full_mode = FULL_FIFO;
    adv_mode = ADV_RANDOM;
    adv_percent = 80;
    epoch_flip_percent = 5;
    for (int i = 0; i < packets; i++) begin
      int kind = $urandom_range(0, 99);
      if (kind < 5) begin
        add_idle_segment();
      end else if (kind < 10) begin
        add_packet($urandom_range(1, 700), $urandom_range(0, PORTS - 1), 1'($urandom), 1'b1);
      end else if (kind < 60) begin
        add_packet($urandom_range(1, 300), $urandom_range(0, PORTS - 1), 1'($urandom));
      end else begin
        add_packet($urandom_range(1, 2000), $urandom_range(0, PORTS - 1), 1'($urandom));
      end
      if (seg_stream.size() > 8) begin
        flush_stream(30, (kind % 9 == 0) ? HOLD + 2 : 2);
      end
      if (kind == 0) begin
        // a long freeze overflows the fifo
        flush_stream(30, 2);
        wait_sent();
        adv_mode = ADV_LOW;
        while (seg_stream.size() < DEPTH * 3) begin
          add_packet($urandom_range(1, 1000), $urandom_range(0, PORTS - 1));
        end
        flush_stream(10, 2);
        wait_sent();
        adv_mode = ADV_RANDOM;
      end
    end
    flush_stream(20, 2);
    wait_sent();
    epoch_flip_percent = 0;
    finish("random traffic with overflow under random stalls");
    full_mode = FULL_NEVER;
  endtask

  // a start in the last segment whose next beat comes after every wait up to and past the bound,
  // ending in segment 0 of that beat or later, beside packets starting in every other segment
  task automatic t_last_segment_waits();
    drain_idle();
    for (int wait_cycles = 0; wait_cycles <= HOLD + 1; wait_cycles++) begin
      for (int length = 1; length <= 3; length++) begin
        seg_t segs[SEGMENTS];
        for (int s = 0; s < LAST; s++) begin
          segs[s] = seg_single(s, 40 + s);
        end
        segs[LAST] = seg_start(wait_cycles % PORTS);
        send_beat(segs);
        idle(wait_cycles);
        segs[0] = (length == 1) ? seg_end(100) : seg_mid();
        for (int s = 1; s < SEGMENTS; s++) begin
          segs[s] = (length == 2 && s == 1) ? seg_end(7) : seg_mid();
        end
        send_beat(segs);
        if (length == 3) begin
          send(seg_end(128), seg_idle());
        end
        idle(2);
      end
    end
    finish("starts in the last segment at every wait");
  endtask

  task automatic t_reset_mid_traffic();
    adv_mode = ADV_RANDOM;
    adv_percent = 70;
    for (int i = 0; i < 30; i++) begin
      add_packet($urandom_range(1, 600), $urandom_range(0, PORTS - 1));
    end
    flush_stream(30, 2);
    run_cycles(25);
    stim_q.delete();
    adv_mode = ADV_HIGH;
    push_reset(3);
    send(seg_single(5, 64), seg_start(6));
    // a beat in the first cycle after reset is accepted
    send(seg_single(3, 99), seg_start(4));
    send(seg_end(12), seg_idle());
    finish("reset in mid-traffic");
  endtask

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST tb_ingress FAIL watchdog at cycle %0d", cycle);
    $finish;
  end

  initial begin
    int seed;
    int peeks_before;
    string lanes_text;
    // seed 1 keeps the stream drawn from +verilator+seed
    if ($value$plusargs("seed=%d", seed) && seed != 1) begin
      void'($urandom(seed));
    end
    errors = 0;
    peeks = 0;
    cycle = 0;
    full_mode = FULL_NEVER;
    epoch_if.active = 1'b0;
    load_roots(1'b0);
    reset_dut();

    // small fifo and wait parameters run the stress case alone
    if ($test$plusargs("stress_only")) begin
      t_random_overflow(3000);
      $display("tb_ingress: %0d passed, %0d failed", passed, failed);
      $display("TEST tb_ingress %s", (failed == 0 && errors == 0) ? "PASS" : "FAIL");
      $finish;
    end

    t_stray();
    t_restart();
    peeks_before = peeks;
    t_lookahead();
    if (peeks == peeks_before) begin
      $display("FAIL the look-ahead never looked without popping");
      failed++;
    end
    t_lookahead_stalled();
    t_hold_wait();
    for (int prime = 0; prime < 4; prime++) begin
      for (int variant = 0; variant < 4; variant++) begin
        t_overflow(prime, variant);
      end
    end
    t_back_to_back();
    t_segment1_stream();
    epoch_if.active = 1'b1;
    t_random(600, 1);
    load_roots(1'b1);
    t_random(600, 2);
    t_random_overflow(3000);
    t_reset_mid_traffic();
    t_last_segment_waits();

    lanes_text = "";
    for (int s = 0; s < LANES; s++) begin
      lanes_text = {lanes_text, $sformatf(" %0d", heads_checked[s])};
    end
    $display(
        "looks without pop %0d, heads by lane%s, gap %0d, full %0d, truncated %0d, no root %0d, parity %0d",
        peeks, lanes_text, heads_gap, heads_full, heads_trunc, heads_miss, heads_parity);
    $display("tb_ingress: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && errors == 0) begin
      $display("TEST tb_ingress PASS");
    end else begin
      $display("TEST tb_ingress FAIL %0d cases failed", failed);
    end
    $finish;
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST tb_ingress FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
