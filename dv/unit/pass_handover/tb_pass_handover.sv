module tb_pass_handover;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  // hold wait that gives a handover wait of exactly the target, or -1
  function automatic int hold_for_wait(input int target);
    for (int h = 0; h < 256; h++) begin
      if (pass_wait(h) == target) return h;
    end
    return -1;
  endfunction

  // units without a wait, with a register or the shortest RAM, and with a long RAM wait, fed the
  // same slots
  localparam int SHORT_HOLD_WAIT = (hold_for_wait(1) >= 0) ? hold_for_wait(1) : hold_for_wait(2);
  localparam int LONG_HOLD_WAIT = 30;
  localparam int UNITS = 3;
  localparam int ROUNDS = 24;
  localparam int CURSORS = WINDOW_BYTES + 1;
  localparam int PACKET_BYTES = 2 * WINDOW_BYTES + 128;
  localparam int HISTORY = 256;
  localparam int WATCHDOG = 400000;
  localparam int MIN_SEEN = 100;

  int wait_of[UNITS];

  logic clk;
  logic rst_n;
  logic advance;
  slot_t lane_0_slot;
  slot_t lane_1_slot;
  slot_t resume[UNITS];
  logic busy[UNITS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // deep capture entries, written by the testbench before their packet is handed over
  typedef struct {
    logic [DEEP_W-1:0] data;
    int                count;
    logic              ended;
    logic              trunc;
  } deep_entry_t;

  deep_entry_t deep_store[DEEP_ENTRIES];

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    rpe_deep_if deep ();

    rpe_pass_handover #(
        .HOLD_WAIT((u == 0) ? DEFAULT_HOLD_WAIT : ((u == 1) ? SHORT_HOLD_WAIT : LONG_HOLD_WAIT))
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .advance    (advance),
        .lane_0_slot(lane_0_slot),
        .lane_1_slot(lane_1_slot),
        .deep       (deep.handover),
        .resume     (resume[u]),
        .busy       (busy[u])
    );

    // read port: an entry one advancing cycle after its request, held until the next
    always @(posedge clk) begin
      if (advance && deep.read) begin
        deep.data  <= deep_store[deep.index].data;
        deep.count <= DEEP_LEN_W'(deep_store[deep.index].count);
        deep.ended <= deep_store[deep.index].ended;
        deep.trunc <= deep_store[deep.index].trunc;
      end
    end
  end

  // one cycle of input, with the second-lane slot it must become
  typedef struct {
    logic  valid;
    slot_t lane_0;
    slot_t lane_1;
    slot_t expected;
    int    cursor;
    int    kind;
  } case_t;

  // kinds of packet end
  localparam int END_INSIDE = 0;
  localparam int END_AT_EDGE = 1;
  localparam int END_PAST = 2;
  localparam int END_BEYOND_DEEP = 3;
  localparam int END_TRUNCATED = 4;
  localparam int KINDS = 5;

  function automatic slot_t random_slot();
    logic [$bits(slot_t)-1:0] bits;
    for (int i = 0; i < $bits(slot_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    return slot_t'(bits);
  endfunction

  // ones' complement sum in packet alignment, bytes at even offsets high, head window bytes only
  function automatic logic [CSUM_W-1:0] address_sum(input logic [7:0] bytes[PACKET_BYTES],
                                                    input int first, input int count);
    longint total;
    int position;
    total = 0;
    for (int i = 0; i < count; i++) begin
      position = first + i;
      if (position < WINDOW_BYTES) begin
        total += longint'(bytes[position]) << ((position % 2 == 0) ? 8 : 0);
      end
    end
    while (total > 64'hffff) total = (total & 64'hffff) + (total >> 16);
    return CSUM_W'(total);
  endfunction

  int next_deep;
  int seen_kind[KINDS];
  int seen_cursor[UNITS][CURSORS];
  int seen_lane[2];
  int seen_ip[2][2];
  int seen_frozen;
  int seen_whole;
  int seen_full;
  int seen_neither;
  int seen_busy;
  int seen_outer;

  // a handed-over walk at cursor c of a packet that fills the head window
  function automatic case_t handover_case(input int c, input int kind, input int lane);
    case_t t;
    slot_t slot;
    logic [7:0] bytes[PACKET_BYTES];
    int length;
    int kept;
    int deep_count;
    int first;
    logic deep_trunc;
    logic head_trunc;
    logic deep_ended;

    for (int b = 0; b < PACKET_BYTES; b++) bytes[b] = 8'($urandom());

    // packet end as the block gives it
    deep_trunc = 1'b0;
    case (kind)
      END_INSIDE: length = $urandom_range(WINDOW_BYTES + 1, c + WINDOW_BYTES);
      END_AT_EDGE: length = c + WINDOW_BYTES + $urandom_range(0, 1);
      END_PAST: length = $urandom_range(c + WINDOW_BYTES + 1, 2 * WINDOW_BYTES);
      END_BEYOND_DEEP: length = $urandom_range(2 * WINDOW_BYTES + 1, 9216);
      default: begin
        length = $urandom_range(WINDOW_BYTES + 1, PACKET_BYTES);
        deep_trunc = (length <= 2 * WINDOW_BYTES);
      end
    endcase
    kept = (length < 2 * WINDOW_BYTES) ? length : 2 * WINDOW_BYTES;
    deep_count = kept - WINDOW_BYTES;
    deep_ended = (length <= 2 * WINDOW_BYTES) &&
        ((kind != END_TRUNCATED) || ($urandom_range(0, 1) == 0));
    head_trunc = ($urandom_range(0, 49) == 0);

    deep_store[next_deep].data = '0;
    for (int d = 0; d < deep_count; d++) begin
      deep_store[next_deep].data[8*d+:8] = bytes[WINDOW_BYTES+d];
    end
    deep_store[next_deep].count = deep_count;
    deep_store[next_deep].ended = deep_ended;
    deep_store[next_deep].trunc = deep_trunc;

    // the slot as the head lane's last stage leaves it
    slot = random_slot();
    slot.valid = 1'b1;
    slot.resumed = 1'b1;
    slot.running = 1'b0;
    slot.exc = EXC_NONE;
    slot.full = 1'b1;
    slot.whole = 1'b0;
    slot.gap = 1'b0;
    slot.trunc = head_trunc;
    slot.base = '0;
    slot.lane = 1'(lane);
    slot.resume_stage = STAGE_W'($urandom_range(0, STAGES - 1));
    slot.cursor = CURSOR_W'(c);
    slot.win_len = WIN_LEN_W'(WINDOW_BYTES);
    slot.deep_index = DEEP_IDX_W'(next_deep);
    for (int b = 0; b < WINDOW_BYTES; b++) slot.window[8*b+:8] = bytes[b];
    next_deep = (next_deep + 1) % DEEP_ENTRIES;

    // current ip layer at any parity, now and then with its addresses running off the window
    slot.csum.ip.before_base = 1'b0;
    slot.csum.ip.addr_sum = '0;
    if ($urandom_range(0, 9) == 0) begin
      slot.csum.ip.cursor = CURSOR_W'($urandom_range(0, WINDOW_BYTES));
    end else if (slot.csum.ip.ipv6) begin
      slot.csum.ip.cursor = CURSOR_W'($urandom_range(0, WINDOW_BYTES - 40));
    end else begin
      slot.csum.ip.cursor = CURSOR_W'($urandom_range(0, WINDOW_BYTES - 20));
    end

    // the second-lane slot, from the packet bytes
    t.expected = slot;
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      t.expected.window[8*i+:8] = (c + i < kept) ? bytes[c+i] : 8'h00;
    end
    t.expected.win_len = WIN_LEN_W'((kept - c > WINDOW_BYTES) ? WINDOW_BYTES : kept - c);
    t.expected.whole = !head_trunc && !deep_trunc && (length <= c + WINDOW_BYTES);
    t.expected.full = length > c + WINDOW_BYTES;
    t.expected.trunc = head_trunc || deep_trunc;
    t.expected.base = CURSOR_W'(c);
    t.expected.cursor = '0;
    t.expected.running = 1'b1;
    for (int k = 0; k < STAGES; k++) begin
      for (int r = 0; r < RULES; r++) t.expected.records[k][r].valid = 1'b0;
    end
    t.expected.csum.ip.before_base = slot.csum.ip.valid;
    if (slot.csum.ip.valid) begin
      first = int'(slot.csum.ip.cursor) + (slot.csum.ip.ipv6 ? 8 : 12);
      t.expected.csum.ip.addr_sum = address_sum(bytes, first, slot.csum.ip.ipv6 ? 32 : 8);
    end

    t.valid = 1'b1;
    t.cursor = c;
    t.kind = kind;
    t.lane_0 = random_slot();
    t.lane_1 = random_slot();
    t.lane_0.resumed = 1'b0;
    t.lane_1.resumed = 1'b0;
    if (lane == 0) t.lane_0 = slot;
    else t.lane_1 = slot;
    return t;
  endfunction

  // no handover: idle lanes or walks that did not resume
  function automatic case_t quiet_case();
    case_t t;
    t = '{default: '0};
    t.lane_0 = random_slot();
    t.lane_1 = random_slot();
    if (t.lane_0.valid) t.lane_0.resumed = 1'b0;
    if (t.lane_1.valid) t.lane_1.resumed = 1'b0;
    return t;
  endfunction

  // scoreboard, indexed by advancing edge
  case_t history[HISTORY];
  int    edges;
  int    flushed_to;
  int    errors;
  int    checked;
  int    cycle;
  case_t now;

  function automatic logic quiet_slot(input slot_t s);
    logic any;
    any = s.valid || s.running || (|s.node_valid) || s.par.valid || s.csum.ip.valid ||
        s.csum.outer.valid;
    for (int k = 0; k < STAGES; k++) begin
      any = any || s.regions[k].valid || s.hash_trail[k].valid;
      for (int r = 0; r < RULES; r++) any = any || s.records[k][r].valid;
    end
    for (int i = 0; i < IP4_CHECKS; i++) any = any || s.csum.ip4[i].valid;
    for (int j = 0; j < L4_CHECKS; j++) any = any || s.csum.l4[j].valid;
    return !any;
  endfunction

  task automatic check_outputs();
    int index;
    for (int u = 0; u < UNITS; u++) begin
      index = edges - wait_of[u] - 1;
      if (index <= flushed_to || !history[index%HISTORY].valid) begin
        if (!quiet_slot(resume[u])) begin
          errors++;
          if (errors < 20) $display("cycle %0d unit %0d: slot left without a handover", cycle, u);
        end
      end else if (resume[u] !== history[index%HISTORY].expected) begin
        errors++;
        if (errors < 20) begin
          $display(
              "cycle %0d unit %0d: cursor %0d kind %0d, win_len %0d/%0d whole %b/%b full %b/%b trunc %b/%b base %0d addr %h/%h window %s",
              cycle, u, history[index%HISTORY].cursor, history[index%HISTORY].kind,
              resume[u].win_len, history[index%HISTORY].expected.win_len, resume[u].whole,
              history[index%HISTORY].expected.whole, resume[u].full,
              history[index%HISTORY].expected.full, resume[u].trunc,
              history[index%HISTORY].expected.trunc, resume[u].base, resume[u].csum.ip.addr_sum,
              history[index%HISTORY].expected.csum.ip.addr_sum,
              (resume[u].window === history[index%HISTORY].expected.window) ? "same" : "differs");
        end
      end else begin
        checked++;
        seen_cursor[u][history[index%HISTORY].cursor]++;
        if (!advance) seen_frozen++;
      end
    end
  endtask

  // busy from the handover edge until the resume slot has left
  task automatic check_busy();
    logic holding;
    for (int u = 0; u < UNITS; u++) begin
      holding = 1'b0;
      for (int e = edges - wait_of[u] - 1; e <= edges; e++) begin
        if (e > flushed_to && history[e%HISTORY].valid) holding = 1'b1;
      end
      if (holding && busy[u] !== 1'b1) begin
        errors++;
        if (errors < 20) $display("cycle %0d unit %0d: not busy with a walk inside", cycle, u);
      end
      if (holding) seen_busy++;
    end
  endtask

  task automatic count_case(input case_t t);
    slot_t slot;
    if (!t.valid) return;
    slot = t.lane_0.valid && t.lane_0.resumed ? t.lane_0 : t.lane_1;
    seen_kind[t.kind]++;
    seen_lane[slot.lane]++;
    if (slot.csum.ip.valid) seen_ip[slot.csum.ip.ipv6][slot.csum.ip.cursor[0]]++;
    // the outer ip end of the first pass runs on unchanged, as a packet offset
    if (slot.csum.outer.valid) seen_outer++;
    if (t.expected.whole) seen_whole++;
    else if (t.expected.full) seen_full++;
    else seen_neither++;
  endtask

  // inputs change only after an advancing edge, as the lane stages hold them
  task automatic step(input case_t t, input logic go);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST pass_handover FAIL watchdog");
      $fatal(1);
    end
    check_outputs();
    check_busy();
    now = t;
    lane_0_slot = t.lane_0;
    lane_1_slot = t.lane_1;
    advance = go;
    @(posedge clk);
    if (go) begin
      edges++;
      history[edges%HISTORY] = rst_n ? t : quiet_case();
      if (rst_n) count_case(t);
    end
  endtask

  // a case and the frozen cycles that hold it
  task automatic send(input case_t t);
    while ($urandom_range(0, 3) == 0) step(t, 1'b0);
    step(t, 1'b1);
  endtask

  task automatic flush();
    for (int i = 0; i < 2 * LONG_HOLD_WAIT + 8; i++) send(quiet_case());
  endtask

  initial begin
    int order[CURSORS];
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20261222 + 32'(seed) - 1));
    wait_of[0] = pass_wait(DEFAULT_HOLD_WAIT);
    wait_of[1] = pass_wait(SHORT_HOLD_WAIT);
    wait_of[2] = pass_wait(LONG_HOLD_WAIT);
    errors = 0;
    checked = 0;
    cycle = 0;
    edges = 0;
    flushed_to = 0;
    next_deep = 0;
    seen_frozen = 0;
    seen_whole = 0;
    seen_full = 0;
    seen_neither = 0;
    seen_busy = 0;
    seen_outer = 0;
    for (int k = 0; k < KINDS; k++) seen_kind[k] = 0;
    for (int u = 0; u < UNITS; u++) for (int c = 0; c < CURSORS; c++) seen_cursor[u][c] = 0;
    for (int l = 0; l < 2; l++) begin
      seen_lane[l]  = 0;
      seen_ip[l][0] = 0;
      seen_ip[l][1] = 0;
    end
    for (int i = 0; i < HISTORY; i++) history[i] = quiet_case();
    for (int e = 0; e < DEEP_ENTRIES; e++) deep_store[e] = '{default: '0};
    if (wait_of[0] != 0 || SHORT_HOLD_WAIT < 0 || wait_of[1] > 2 || wait_of[2] <= 2) begin
      $display("TEST pass_handover FAIL waits %0d, %0d and %0d do not cover every form",
               wait_of[0], wait_of[1], wait_of[2]);
      $fatal(1);
    end
    $display("waits of %0d, %0d and %0d cycles", wait_of[0], wait_of[1], wait_of[2]);

    rst_n = 1'b0;
    lane_0_slot = '0;
    lane_1_slot = '0;
    advance = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    flushed_to = edges;

    // the first cycle after reset, then every cursor with each kind of end, in random order,
    // from either lane and with quiet cycles and stalls between
    send(handover_case(WINDOW_BYTES, END_PAST, 0));
    for (int round = 0; round < ROUNDS; round++) begin
      for (int c = 0; c < CURSORS; c++) order[c] = c;
      order.shuffle();
      for (int n = 0; n < CURSORS; n++) begin
        int kind;
        kind = (n + round) % KINDS;
        if (kind == END_INSIDE && order[n] == 0) kind = END_AT_EDGE;
        send(handover_case(order[n], kind, $urandom_range(0, 1)));
        while ($urandom_range(0, 2) == 0) send(quiet_case());
      end

      // reset in mid-traffic, once
      if (round == ROUNDS / 2) begin
        for (int i = 0; i < 3; i++) send(handover_case($urandom_range(0, 256), END_PAST, i % 2));
        @(negedge clk);
        rst_n = 1'b0;
        flushed_to = edges + 2 * LONG_HOLD_WAIT + 8;
        repeat (3) step(quiet_case(), 1'b1);
        @(negedge clk);
        rst_n = 1'b1;
        flushed_to = edges;
        check_outputs();
        step(handover_case(0, END_AT_EDGE, 1), 1'b1);
      end
    end
    flush();
    for (int u = 0; u < UNITS; u++) begin
      if (busy[u]) begin
        errors++;
        $display("unit %0d busy after the flush", u);
      end
    end

    $display("checked %0d slots, %0d of them in frozen cycles", checked, seen_frozen);
    $display("ends inside %0d at the edge %0d past %0d beyond the deep bytes %0d truncated %0d",
             seen_kind[END_INSIDE], seen_kind[END_AT_EDGE], seen_kind[END_PAST],
             seen_kind[END_BEYOND_DEEP], seen_kind[END_TRUNCATED]);
    $display("whole %0d full %0d neither %0d, lane 0 %0d lane 1 %0d", seen_whole, seen_full,
             seen_neither, seen_lane[0], seen_lane[1]);
    $display("ipv4 even %0d odd %0d, ipv6 even %0d odd %0d", seen_ip[0][0], seen_ip[0][1],
             seen_ip[1][0], seen_ip[1][1]);
    $display("outer ip ends carried %0d", seen_outer);
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < CURSORS; c++) begin
        if (seen_cursor[u][c] == 0) begin
          errors++;
          $display("unit %0d never checked cursor %0d", u, c);
        end
      end
    end
    for (int k = 0; k < KINDS; k++) if (seen_kind[k] < MIN_SEEN) errors++;
    if (seen_whole < MIN_SEEN || seen_full < MIN_SEEN || seen_neither < MIN_SEEN ||
        seen_lane[0] < MIN_SEEN || seen_lane[1] < MIN_SEEN || seen_frozen < MIN_SEEN ||
        seen_ip[0][1] < MIN_SEEN || seen_ip[1][1] < MIN_SEEN || seen_busy < MIN_SEEN ||
        seen_outer < MIN_SEEN) begin
      errors++;
      $display("too few of some case");
    end

    if (errors == 0 && checked > UNITS * ROUNDS * CURSORS * 9 / 10) begin
      $display("TEST pass_handover PASS");
      $finish;
    end else begin
      $display("TEST pass_handover FAIL %0d mismatches, %0d slots checked", errors, checked);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST pass_handover FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
