module tb_csum_window;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  localparam int KEEP_AT = LAT_TLV;
  localparam int OUT_AT = LAT_TLV + LAT_ASSEMBLE;
  localparam int RANDOM_PACKETS = 6000;
  localparam int WATCHDOG = 200000;
  localparam int MIN_SEEN = 40;

  logic                         clk;
  logic                         rst_n;
  logic                         advance;

  logic        [  WINDOW_W-1:0] window;
  logic        [ WIN_LEN_W-1:0] win_len;
  logic                         valid;
  logic                         whole;
  logic                         gap;
  ip4_check_t  [IP4_CHECKS-1:0] ip4_check;
  l4_check_t   [ L4_CHECKS-1:0] l4_check;
  outer_check_t                 outer_check;
  logic        [    STAGES-1:0] keep;
  ip4_result_e [IP4_CHECKS-1:0] ip4;
  l4_part_t    [ L4_CHECKS-1:0] l4;
  ip_length_part_t              ip_length;

  rpe_csum_window #(
      .KEEP_AT(KEEP_AT),
      .OUT_AT (OUT_AT)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .valid    (valid),
      .window   (window),
      .win_len  (win_len),
      .whole    (whole),
      .gap      (gap),
      .base     ('0),
      .ip4_check(ip4_check),
      .l4_check (l4_check),
      .outer_check(outer_check),
      .keep     (keep),
      .ip4      (ip4),
      .l4       (l4),
      .ip_length(ip_length)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // one packet as the last stage hands it over, with the TLV stop of its walk
  typedef struct {
    logic       valid;
    logic [7:0] bytes[WINDOW_BYTES];
    int         win_len;
    logic       whole;
    logic       gap;
    ip4_check_t ip4[IP4_CHECKS];
    l4_check_t  l4[L4_CHECKS];
    outer_check_t outer;
    int         tlv_stop;
  } packet_t;

  typedef struct packed {
    logic                         valid;
    logic [STAGES-1:0]            keep;
    ip4_result_e [IP4_CHECKS-1:0] ip4;
    l4_part_t [L4_CHECKS-1:0]     l4;
    ip_length_part_t              ip_length;
  } expect_t;

  // reference model, a plain byte loop over the rules of the specification
  function automatic int window_byte(input packet_t p, input int offset);
    if (offset < 0 || offset >= WINDOW_BYTES) return 0;
    return int'(p.bytes[offset]);
  endfunction

  function automatic int fold(input longint value);
    while (value > 64'hffff) value = (value & 64'hffff) + (value >> 16);
    return int'(value);
  endfunction

  function automatic int swap16(input int value);
    return ((value & 'hff) << 8) | ((value >> 8) & 'hff);
  endfunction

  // bytes at even packet offsets are high bytes
  function automatic longint range_sum(input packet_t p, input int first, input int last);
    longint total;
    total = 0;
    for (int offset = first; offset < last; offset++) begin
      if (offset % 2 == 0) total += longint'(window_byte(p, offset)) << 8;
      else total += longint'(window_byte(p, offset));
    end
    return total;
  endfunction

  function automatic int protocol_of(input csum_kind_e kind);
    case (kind)
      CSUM_TCP: return 6;
      CSUM_UDP: return 17;
      CSUM_ICMPV6: return 58;
      default: return 0;
    endcase
  endfunction

  function automatic logic has_pseudo(input l4_check_t c);
    return c.ip_valid && (c.kind != CSUM_ICMPV4);
  endfunction

  function automatic int address_first(input l4_check_t c);
    return int'(c.ip_cursor) + (c.ipv6 ? 8 : 12);
  endfunction

  function automatic int address_bytes(input l4_check_t c);
    return c.ipv6 ? 32 : 8;
  endfunction

  // pseudo-header in its own alignment, then swapped for an odd start
  function automatic int pseudo_sum(input packet_t p, input l4_check_t c);
    longint total;
    longint length;
    int first;
    if (!has_pseudo(c)) return 0;
    total = 0;
    first = address_first(c);
    for (int i = 0; i < address_bytes(c); i += 2) begin
      total += (longint'(window_byte(p, first + i)) << 8) + longint'(window_byte(p, first + i + 1));
    end
    length = longint'(c.range_end) - longint'(c.start);
    total += longint'(protocol_of(c.kind));
    total += (length >> 16) & 'hffff;
    total += length & 'hffff;
    if (c.start[0]) return swap16(fold(total));
    return fold(total);
  endfunction

  function automatic int capacity_of(input packet_t p);
    return p.gap ? SEG_BYTES : WINDOW_BYTES;
  endfunction

  // window part of an L4 check, the range clipped at the capacity or the packet end
  function automatic int l4_window_sum(input packet_t p, input l4_check_t c);
    int last;
    if (c.to_end) begin
      last = (p.win_len < capacity_of(p)) ? p.win_len : capacity_of(p);
    end else begin
      last = (int'(c.range_end) < capacity_of(p)) ? int'(c.range_end) : capacity_of(p);
    end
    return fold(range_sum(p, int'(c.start), last) + longint'(pseudo_sum(p, c)));
  endfunction

  function automatic logic counted(input packet_t p, input logic [STAGE_W-1:0] stage);
    return (p.tlv_stop < 0) || (int'(stage) <= p.tlv_stop);
  endfunction

  function automatic l4_part_t l4_model(input packet_t p, input l4_check_t c);
    l4_part_t part;
    int capacity;
    int sum;
    part = '0;
    capacity = capacity_of(p);
    if (!p.valid || !c.valid || !counted(p, c.stage)) return part;
    if (c.unverified) begin
      part.result = L4_UNVERIFIED;
      return part;
    end
    if (c.no_sum) return part;
    sum = l4_window_sum(p, c);
    if (c.to_end) begin
      if (p.whole) begin
        part.result = (sum == 'hffff) ? L4_GOOD : L4_BAD;
      end else begin
        part.pending = 1'b1;
        part.to_end  = 1'b1;
        part.sum     = CSUM_W'(sum);
      end
    end else if (int'(c.range_end) <= capacity) begin
      if (p.whole && p.win_len >= int'(c.range_end)) begin
        part.result = (sum == 'hffff) ? L4_GOOD : L4_BAD;
      end else begin
        part.result = L4_UNVERIFIED;
      end
    end else if (p.whole) begin
      part.result = L4_UNVERIFIED;
    end else begin
      part.pending   = 1'b1;
      part.sum       = CSUM_W'(sum);
      part.range_end = c.range_end;
    end
    return part;
  endfunction

  function automatic expect_t model(input packet_t p);
    expect_t e;
    e = '0;
    e.valid = p.valid;
    for (int k = 0; k < STAGES; k++) e.keep[k] = (p.tlv_stop < 0) || (k <= p.tlv_stop);
    for (int i = 0; i < IP4_CHECKS; i++) begin
      if (p.valid && p.ip4[i].valid && counted(p, p.ip4[i].stage)) begin
        e.ip4[i] = (fold(range_sum(p, int'(p.ip4[i].start), int'(p.ip4[i].stop))) == 'hffff) ?
            IP4_GOOD : IP4_BAD;
      end
    end
    for (int j = 0; j < L4_CHECKS; j++) e.l4[j] = l4_model(p, p.l4[j]);

    // the outer ip end goes to egress as it is, when its node counts
    if (p.valid && p.outer.valid && counted(p, p.outer.stage)) begin
      e.ip_length.pending = 1'b1;
      e.ip_length.ip_end  = p.outer.ip_end;
    end
    return e;
  endfunction

  // stimulus
  function automatic packet_t idle_packet();
    packet_t p;
    p.valid = 1'b0;
    for (int b = 0; b < WINDOW_BYTES; b++) p.bytes[b] = 8'h00;
    p.win_len  = 0;
    p.whole    = 1'b0;
    p.gap      = 1'b0;
    p.tlv_stop = -1;
    for (int i = 0; i < IP4_CHECKS; i++) p.ip4[i] = '0;
    for (int j = 0; j < L4_CHECKS; j++) p.l4[j] = '0;
    p.outer = '0;
    return p;
  endfunction

  // The outer ip ends are drawn from a stream of their own, a xorshift generator, so that the
  // other checks see the same packets as without them.
  int unsigned outer_state = 32'h1d872b41;

  function automatic int unsigned outer_draw();
    outer_state ^= outer_state << 13;
    outer_state ^= outer_state >> 17;
    outer_state ^= outer_state << 5;
    return outer_state;
  endfunction

  // an outer ip end, set only for a packet that the window does not hold whole
  function automatic outer_check_t random_outer(input logic whole);
    outer_check_t c;
    c.valid  = !whole && (outer_draw() % 3 == 0);
    c.stage  = STAGE_W'(outer_draw() % STAGES);
    c.ip_end = IP_END_W'(outer_draw());
    return c;
  endfunction

  // overwrite a word of the range so that the L4 sum comes to 0xffff
  function automatic void fix_l4(inout packet_t p, input l4_check_t c);
    int last;
    int word;
    int total;
    int first;
    last = c.to_end ? p.win_len : int'(c.range_end);
    if (last > p.win_len) last = p.win_len;
    if (last > capacity_of(p)) last = capacity_of(p);
    first = int'(c.start) + int'(c.start[0]);
    if (last - first < 2) return;
    word = first + 2 * $urandom_range(0, (last - first) / 2 - 1);
    if (has_pseudo(
            c
        ) && word + 1 >= address_first(
            c
        ) && word < address_first(
            c
        ) + address_bytes(
            c
        )) begin
      return;
    end
    p.bytes[word]   = 8'h00;
    p.bytes[word+1] = 8'h00;
    total           = l4_window_sum(p, c);
    p.bytes[word]   = 8'(~total >> 8);
    p.bytes[word+1] = 8'(~total);
  endfunction

  // the checksum field of an IPv4 header, in the header's own alignment
  function automatic void fix_ip4(inout packet_t p, input ip4_check_t c);
    longint total;
    int first;
    int last;
    first = int'(c.start);
    last  = int'(c.stop);
    if (last - first < 12) return;
    p.bytes[first+10] = 8'h00;
    p.bytes[first+11] = 8'h00;
    total = 0;
    for (int i = first; i < last; i += 2) begin
      total += (longint'(window_byte(p, i)) << 8) + longint'(window_byte(p, i + 1));
    end
    p.bytes[first+10] = 8'(~fold(total) >> 8);
    p.bytes[first+11] = 8'(~fold(total));
  endfunction

  function automatic l4_check_t random_l4(input packet_t p);
    l4_check_t c;
    int capacity;
    int a;
    int r;
    int min_len;
    capacity = capacity_of(p);
    c = '0;
    c.valid = ($urandom_range(0, 3) != 0);
    c.stage = STAGE_W'($urandom_range(0, STAGES - 1));
    case ($urandom_range(
        0, 3
    ))
      0: c.kind = CSUM_TCP;
      1: c.kind = CSUM_UDP;
      2: c.kind = CSUM_ICMPV4;
      default: c.kind = CSUM_ICMPV6;
    endcase
    c.ip_valid = ($urandom_range(0, 7) != 0);
    c.ipv6 = 1'($urandom());
    c.ip_cursor = CURSOR_W'($urandom_range(0, 200));
    a = (c.ip_valid && $urandom_range(0, 3) != 0) ?
        int'(c.ip_cursor) + (c.ipv6 ? 40 : 20) + $urandom_range(0, 24) : $urandom_range(0, 256);
    if (a > WINDOW_BYTES) a = $urandom_range(0, WINDOW_BYTES);
    c.start = CURSOR_W'(a);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: r = a + $urandom_range(0, (capacity > a) ? capacity - a : 0);
      3: r = p.win_len + $urandom_range(0, 2) - 1;
      4: r = capacity + $urandom_range(0, 1);
      5: r = a + $urandom_range(0, 40);
      6, 7, 8: r = capacity + 1 + $urandom_range(0, 9216);
      default: r = $urandom_range(0, (1 << IP_END_W) - 1);
    endcase
    if (r < 0) r = 0;
    c.range_end = IP_END_W'(r);
    min_len = (c.kind == CSUM_TCP) ? 20 : 8;

    // flags as the stage that took the node sets them
    c.to_end = (c.kind == CSUM_ICMPV4) && !c.ip_valid;
    if (c.to_end) c.range_end = IP_END_W'($urandom());
    c.unverified = (!c.ip_valid && (c.kind != CSUM_ICMPV4)) ||
        (c.ip_valid && (r < a + min_len)) || ($urandom_range(0, 11) == 0);
    c.no_sum = (c.kind == CSUM_UDP) && ($urandom_range(0, 7) == 0);
    return c;
  endfunction

  function automatic packet_t random_packet();
    packet_t p;
    int mode;
    p = idle_packet();
    p.valid = ($urandom_range(0, 11) != 0);
    mode = $urandom_range(0, 19);
    if (mode < 7) begin
      p.whole = 1'b1;
      p.win_len = ($urandom_range(0, 3) == 0) ? $urandom_range(0, WINDOW_BYTES) :
          $urandom_range(WINDOW_BYTES - 80, WINDOW_BYTES);
    end else if (mode < 13) begin
      p.win_len = WINDOW_BYTES;
    end else if (mode < 16) begin
      p.win_len = $urandom_range(0, WINDOW_BYTES);
    end else begin
      p.gap     = 1'b1;
      p.win_len = SEG_BYTES;
    end
    for (int b = 0; b < WINDOW_BYTES; b++) p.bytes[b] = 8'($urandom());
    if ($urandom_range(0, 15) == 0) begin
      for (int b = 0; b < WINDOW_BYTES; b++) p.bytes[b] = 8'h00;
    end

    // bytes past the end read as zero, but a gap packet keeps stray bytes behind its segment so
    // that the capacity shows in the sums
    for (int b = p.win_len; b < WINDOW_BYTES; b++) begin
      if (!p.gap) p.bytes[b] = 8'h00;
    end

    p.tlv_stop = ($urandom_range(0, 2) == 0) ? $urandom_range(0, STAGES - 1) : -1;
    for (int j = 0; j < L4_CHECKS; j++) begin
      p.l4[j] = random_l4(p);
      if ($urandom_range(0, 1) == 0) fix_l4(p, p.l4[j]);
    end
    for (int i = 0; i < IP4_CHECKS; i++) begin
      int first;
      int length;
      p.ip4[i].valid = ($urandom_range(0, 3) != 0);
      p.ip4[i].stage = STAGE_W'($urandom_range(0, STAGES - 1));
      length = 20 + 4 * $urandom_range(0, 10);
      first = $urandom_range(0, capacity_of(p) - length);
      p.ip4[i].start = CURSOR_W'(first);
      p.ip4[i].stop = CURSOR_W'(first + length);
      if ($urandom_range(0, 1) == 0) fix_ip4(p, p.ip4[i]);
    end
    p.outer = random_outer(p.whole);
    return p;
  endfunction

  // scoreboard
  expect_t shadow        [OUT_AT];
  int      errors;
  int      checked;
  int      cycle;
  int      seen_ip4      [     4];
  int      seen_l4       [     4];
  int      seen_pending;
  int      seen_to_end;
  int      seen_dropped;
  int      seen_odd_good;
  int      seen_outer;
  int      seen_outer_dropped;

  task automatic clear_shadow();
    for (int i = 0; i < OUT_AT; i++) shadow[i] = '0;
  endtask

  task automatic check_output();
    expect_t e;
    e = shadow[OUT_AT-1];
    if (ip4 !== e.ip4 || l4 !== e.l4) begin
      errors++;
      if (errors < 20) begin
        $display("cycle %0d: ip4 %h l4 %h, expected ip4 %h l4 %h", cycle, ip4, l4, e.ip4, e.l4);
      end
      return;
    end
    if (ip_length !== e.ip_length) begin
      errors++;
      if (errors < 20) begin
        $display("cycle %0d: ip length %h, expected %h", cycle, ip_length, e.ip_length);
      end
      return;
    end
    if (!e.valid) return;
    checked++;
    if (e.ip_length.pending) seen_outer++;
    for (int i = 0; i < IP4_CHECKS; i++) seen_ip4[int'(e.ip4[i])]++;
    for (int j = 0; j < L4_CHECKS; j++) begin
      if (e.l4[j].pending) begin
        seen_pending++;
        if (e.l4[j].to_end) seen_to_end++;
      end else begin
        seen_l4[int'(e.l4[j].result)]++;
      end
    end
  endtask

  task automatic drive(input packet_t p, input logic go);
    for (int b = 0; b < WINDOW_BYTES; b++) window[8*b+:8] = p.bytes[b];
    valid   = p.valid;
    win_len = WIN_LEN_W'(p.win_len);
    whole   = p.whole;
    gap     = p.gap;
    for (int i = 0; i < IP4_CHECKS; i++) ip4_check[i] = p.ip4[i];
    for (int j = 0; j < L4_CHECKS; j++) l4_check[j] = p.l4[j];
    outer_check = p.outer;
    advance = go;

    // the stop point of the packet now at KEEP_AT
    keep = shadow[KEEP_AT-1].keep;
    if (go) begin
      for (int i = OUT_AT - 1; i > 0; i--) shadow[i] = shadow[i-1];
      shadow[0] = model(p);
      if (p.valid) begin
        for (int j = 0; j < L4_CHECKS; j++) begin
          if (p.l4[j].valid && !counted(p, p.l4[j].stage)) seen_dropped++;
          if (p.l4[j].start[0] && shadow[0].l4[j].result == L4_GOOD) seen_odd_good++;
        end
        if (p.outer.valid && !counted(p, p.outer.stage)) seen_outer_dropped++;
      end
    end
  endtask

  task automatic step(input packet_t p, input logic go);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST csum_window FAIL watchdog");
      $fatal(1);
    end
    check_output();
    drive(p, go);
  endtask

  task automatic flush();
    for (int i = 0; i < OUT_AT + 1; i++) step(idle_packet(), 1'b1);
  endtask

  // one packet alone, then its outputs against values worked by hand
  task automatic run_directed(input packet_t p, input ip4_result_e [IP4_CHECKS-1:0] want_ip4,
                              input l4_part_t [L4_CHECKS-1:0] want_l4, input string name);
    step(p, 1'b1);
    for (int i = 0; i < OUT_AT - 1; i++) step(idle_packet(), 1'b1);
    @(negedge clk);
    if (ip4 !== want_ip4 || l4 !== want_l4) begin
      errors++;
      $display("directed %s: ip4 %h l4 %h, expected ip4 %h l4 %h", name, ip4, l4, want_ip4,
               want_l4);
    end
    cycle++;
    check_output();
    drive(idle_packet(), 1'b1);
  endtask

  // an outer ip end alone, against its value worked by hand
  task automatic run_outer(input packet_t p, input ip_length_part_t want, input string name);
    step(p, 1'b1);
    for (int i = 0; i < OUT_AT - 1; i++) step(idle_packet(), 1'b1);
    @(negedge clk);
    if (ip_length !== want) begin
      errors++;
      $display("directed %s: ip length %h, expected %h", name, ip_length, want);
    end
    cycle++;
    check_output();
    drive(idle_packet(), 1'b1);
  endtask

  function automatic packet_t from_hex(input logic [7:0] bytes[$], input int shift);
    packet_t p;
    p = idle_packet();
    p.valid = 1'b1;
    p.whole = 1'b1;
    p.win_len = bytes.size() + shift;
    for (int b = 0; b < bytes.size(); b++) p.bytes[b+shift] = bytes[b];
    return p;
  endfunction

  function automatic ip4_check_t make_ip4(input int stage, input int first, input int last);
    ip4_check_t c;
    c = '0;
    c.valid = 1'b1;
    c.stage = STAGE_W'(stage);
    c.start = CURSOR_W'(first);
    c.stop = CURSOR_W'(last);
    return c;
  endfunction

  function automatic l4_check_t make_l4(input int stage, input csum_kind_e kind, input int first,
                                        input int last, input logic ipv6, input int ip_cursor);
    l4_check_t c;
    c           = '0;
    c.valid     = 1'b1;
    c.stage     = STAGE_W'(stage);
    c.kind      = kind;
    c.start     = CURSOR_W'(first);
    c.range_end = IP_END_W'(last);
    c.ip_valid  = 1'b1;
    c.ipv6      = ipv6;
    c.ip_cursor = CURSOR_W'(ip_cursor);
    return c;
  endfunction

  function automatic l4_part_t finished(input l4_result_e result);
    l4_part_t part;
    part = '0;
    part.result = result;
    return part;
  endfunction

  // second-pass window: packet bytes from the base c, packet offsets in the checks
  localparam int PACKET_BYTES = 2048;
  localparam int SECOND_PACKETS = 6000;

  logic        [  WINDOW_W-1:0] second_window;
  logic        [ WIN_LEN_W-1:0] second_win_len;
  logic                         second_valid;
  logic                         second_whole;
  logic        [  CURSOR_W-1:0] second_base;
  ip4_check_t  [IP4_CHECKS-1:0] second_ip4_check;
  l4_check_t   [ L4_CHECKS-1:0] second_l4_check;
  outer_check_t                 second_outer_check;
  logic        [    STAGES-1:0] second_keep;
  ip4_result_e [IP4_CHECKS-1:0] second_ip4;
  l4_part_t    [ L4_CHECKS-1:0] second_l4;
  ip_length_part_t              second_ip_length;
  logic                         second_advance;

  rpe_csum_window #(
      .PASS   (1),
      .KEEP_AT(KEEP_AT),
      .OUT_AT (OUT_AT)
  ) u_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (second_advance),
      .valid    (second_valid),
      .window   (second_window),
      .win_len  (second_win_len),
      .whole    (second_whole),
      .gap      (1'b0),
      .base     (second_base),
      .ip4_check(second_ip4_check),
      .l4_check (second_l4_check),
      .outer_check(second_outer_check),
      .keep     (second_keep),
      .ip4      (second_ip4),
      .l4       (second_l4),
      .ip_length(second_ip_length)
  );

  typedef struct {
    logic       valid;
    int         base;
    int         length;
    logic       whole;
    logic [7:0] bytes[PACKET_BYTES];
    ip4_check_t ip4[IP4_CHECKS];
    l4_check_t  l4[L4_CHECKS];
    outer_check_t outer;
    int         tlv_stop;
  } deep_t;

  // a pending check is judged as the egress completes it, from packet byte 256 to its end, with a
  // range start past byte 256 given as an offset when the check has no pseudo-header
  typedef struct packed {
    logic                    pending;
    logic                    to_end;
    logic [16:0]             range_end;
    logic [SUM_OFFSET_W-1:0] nonzero_from;
    logic [15:0]             later_sum;
    logic                    good;
    logic                    zero;
    l4_part_t                exact;
  } second_l4_t;

  typedef struct packed {
    logic                         valid;
    logic [STAGES-1:0]            keep;
    ip4_result_e [IP4_CHECKS-1:0] ip4;
    second_l4_t [L4_CHECKS-1:0]   l4;
    ip_length_part_t              ip_length;
  } second_expect_t;

  function automatic int packet_byte(input deep_t d, input int offset);
    if (offset < 0 || offset >= d.length || offset >= PACKET_BYTES) return 0;
    return int'(d.bytes[offset]);
  endfunction

  function automatic longint packet_sum(input deep_t d, input int first, input int last);
    longint total;
    total = 0;
    for (int offset = first; offset < last; offset++) begin
      if (offset % 2 == 0) total += longint'(packet_byte(d, offset)) << 8;
      else total += longint'(packet_byte(d, offset));
    end
    return total;
  endfunction

  function automatic int second_win_len_of(input deep_t d);
    return (d.length - d.base < WINDOW_BYTES) ? d.length - d.base : WINDOW_BYTES;
  endfunction

  // packet offset of the paired layer's addresses
  function automatic int second_address(input deep_t d, input l4_check_t c);
    return (c.ip_before_base ? 0 : d.base) + int'(c.ip_cursor) + (c.ipv6 ? 8 : 12);
  endfunction

  // the handover's sum of the addresses, in packet alignment
  function automatic logic [CSUM_W-1:0] address_sum(input deep_t d, input l4_check_t c);
    return CSUM_W'(fold(packet_sum(d, second_address(d, c), second_address(d, c) +
                                   address_bytes(c))));
  endfunction

  function automatic int second_pseudo(input deep_t d, input l4_check_t c);
    longint total;
    longint length;
    int first;
    int a;
    if (!has_pseudo(c)) return 0;
    a = d.base + int'(c.start);
    first = second_address(d, c);
    total = 0;
    for (int i = 0; i < address_bytes(c); i += 2) begin
      total += (longint'(packet_byte(d, first + i)) << 8) + longint'(packet_byte(d, first + i + 1));
    end
    length = longint'(c.range_end) - longint'(a);
    total += longint'(protocol_of(c.kind));
    total += (length >> 16) & 'hffff;
    total += length & 'hffff;
    if (a % 2 == 1) return swap16(fold(total));
    return fold(total);
  endfunction

  // the whole L4 sum over [a, last) as the specification defines it
  function automatic int second_direct(input deep_t d, input l4_check_t c, input int last);
    int a;
    a = d.base + int'(c.start);
    return fold(packet_sum(d, a, last) + longint'(second_pseudo(d, c)));
  endfunction

  function automatic second_l4_t second_l4_model(input deep_t d, input l4_check_t c);
    second_l4_t part;
    int capacity;
    int last;
    int direct;
    part = '0;
    capacity = d.base + WINDOW_BYTES;
    if (!d.valid || !c.valid || !((d.tlv_stop < 0) || (int'(c.stage) <= d.tlv_stop))) return part;
    if (c.unverified) begin
      part.exact.result = L4_UNVERIFIED;
      return part;
    end
    if (c.no_sum) return part;
    if (c.to_end) begin
      if (d.whole) begin
        part.exact.result = (second_direct(d, c, d.length) == 'hffff) ? L4_GOOD : L4_BAD;
        return part;
      end
      part.to_end = 1'b1;
      last = d.length;
    end else if (int'(c.range_end) <= capacity) begin
      part.exact.result = (d.whole && d.length >= int'(c.range_end) &&
          second_direct(d, c, int'(c.range_end)) == 'hffff) ? L4_GOOD :
          (d.whole && d.length >= int'(c.range_end)) ? L4_BAD : L4_UNVERIFIED;
      return part;
    end else if (d.whole) begin
      part.exact.result = L4_UNVERIFIED;
      return part;
    end else begin
      part.range_end = c.range_end;
      last = int'(c.range_end);
    end
    part.pending = 1'b1;
    part.later_sum = 16'(fold(packet_sum(d, WINDOW_BYTES, last)));
    if (d.base + int'(c.start) > WINDOW_BYTES && !has_pseudo(c)) begin
      part.nonzero_from = SUM_OFFSET_W'(d.base + int'(c.start) - WINDOW_BYTES);
    end
    direct = second_direct(d, c, last);
    part.good = (direct == 'hffff);
    part.zero = (direct == 0);
    return part;
  endfunction

  function automatic second_expect_t second_model(input deep_t d);
    second_expect_t e;
    e = '0;
    e.valid = d.valid;
    for (int k = 0; k < STAGES; k++) e.keep[k] = (d.tlv_stop < 0) || (k <= d.tlv_stop);
    for (int i = 0; i < IP4_CHECKS; i++) begin
      if (d.valid && d.ip4[i].valid && ((d.tlv_stop < 0) || (int'(d.ip4[i].stage) <= d.tlv_stop)))
      begin
        e.ip4[i] = (fold(packet_sum(d, d.base + int'(d.ip4[i].start),
                                    d.base + int'(d.ip4[i].stop))) == 'hffff) ?
            IP4_GOOD : IP4_BAD;
      end
    end
    for (int j = 0; j < L4_CHECKS; j++) e.l4[j] = second_l4_model(d, d.l4[j]);
    if (d.valid && d.outer.valid && ((d.tlv_stop < 0) || (int'(d.outer.stage) <= d.tlv_stop))) begin
      e.ip_length.pending = 1'b1;
      e.ip_length.ip_end  = d.outer.ip_end;
    end
    return e;
  endfunction

  // one word at an even packet offset in [first, last) made to bring the sum to 0xffff
  function automatic void second_fix(inout deep_t d, input l4_check_t c, input int first,
                                     input int last);
    int word;
    int total;
    int address;
    first = first + first % 2;
    if (last > d.length) last = d.length;
    if (last - first < 2) return;
    word = first + 2 * $urandom_range(0, (last - first) / 2 - 1);
    address = second_address(d, c);
    if (has_pseudo(c) && word + 1 >= address && word < address + address_bytes(c)) return;
    d.bytes[word]   = 8'h00;
    d.bytes[word+1] = 8'h00;
    total           = second_direct(d, c, c.to_end ? d.length : int'(c.range_end));
    d.bytes[word]   = 8'(~total >> 8);
    d.bytes[word+1] = 8'(~total);
  endfunction

  function automatic l4_check_t second_random_l4(input deep_t d);
    l4_check_t c;
    int a;
    int r;
    int min_len;
    int split;
    c = '0;
    c.valid = ($urandom_range(0, 3) != 0);
    c.stage = STAGE_W'($urandom_range(0, STAGES - 1));
    case ($urandom_range(0, 3))
      0: c.kind = CSUM_TCP;
      1: c.kind = CSUM_UDP;
      2: c.kind = CSUM_ICMPV4;
      default: c.kind = CSUM_ICMPV6;
    endcase
    c.ip_valid = ($urandom_range(0, 7) != 0);
    c.ipv6 = 1'($urandom());
    c.ip_before_base = c.ip_valid && ($urandom_range(0, 1) == 0);
    c.ip_cursor = CURSOR_W'($urandom_range(0, 200));

    // starts on both sides of packet byte 256
    split = WINDOW_BYTES - d.base;
    case ($urandom_range(0, 3))
      0: a = split + $urandom_range(0, 6) - 3;
      1: a = $urandom_range(0, split);
      default: a = $urandom_range(0, WINDOW_BYTES - 1);
    endcase
    if (a < 0) a = 0;
    if (a > WINDOW_BYTES - 1) a = WINDOW_BYTES - 1;
    c.start = CURSOR_W'(a);
    a = d.base + a;
    case ($urandom_range(0, 9))
      0, 1: r = a + $urandom_range(0, d.base + WINDOW_BYTES - a);
      2: r = d.length + $urandom_range(0, 2) - 1;
      3: r = d.base + WINDOW_BYTES + $urandom_range(0, 1);
      4: r = a + $urandom_range(0, 40);
      5, 6, 7: r = d.base + WINDOW_BYTES + 1 + $urandom_range(0, 500);
      8: r = d.length;
      default: r = $urandom_range(0, PACKET_BYTES - 1);
    endcase
    if (r < 0) r = 0;
    if (r > PACKET_BYTES - 1) r = PACKET_BYTES - 1;
    c.range_end = IP_END_W'(r);
    min_len = (c.kind == CSUM_TCP) ? 20 : 8;
    c.to_end = (c.kind == CSUM_ICMPV4) && !c.ip_valid;
    if (c.to_end) c.range_end = '0;
    c.unverified = (!c.ip_valid && (c.kind != CSUM_ICMPV4)) ||
        (c.ip_valid && (r < a + min_len)) || ($urandom_range(0, 11) == 0);
    c.no_sum = (c.kind == CSUM_UDP) && ($urandom_range(0, 7) == 0);
    if (c.ip_before_base) c.ip_addr_sum = address_sum(d, c);
    return c;
  endfunction

  function automatic deep_t second_packet();
    deep_t d;
    d.valid = ($urandom_range(0, 11) != 0);
    case ($urandom_range(0, 5))
      0: d.base = WINDOW_BYTES;
      1: d.base = 2 * $urandom_range(0, WINDOW_BYTES / 2) + 1;
      default: d.base = $urandom_range(0, WINDOW_BYTES);
    endcase
    if (d.base > WINDOW_BYTES) d.base = WINDOW_BYTES - 1;
    d.whole = (d.base > 0) && ($urandom_range(0, 2) == 0);
    if (d.whole) d.length = $urandom_range(WINDOW_BYTES + 1, d.base + WINDOW_BYTES);
    else d.length = d.base + WINDOW_BYTES + $urandom_range(1, 600);
    for (int b = 0; b < PACKET_BYTES; b++) d.bytes[b] = (b < d.length) ? 8'($urandom()) : 8'h00;
    if ($urandom_range(0, 15) == 0) begin
      for (int b = 0; b < PACKET_BYTES; b++) d.bytes[b] = 8'h00;
    end
    d.tlv_stop = ($urandom_range(0, 2) == 0) ? $urandom_range(0, STAGES - 1) : -1;
    for (int j = 0; j < L4_CHECKS; j++) begin
      d.l4[j] = second_random_l4(d);
      if ($urandom_range(0, 1) == 0) begin
        if (d.whole || (!d.l4[j].to_end && int'(d.l4[j].range_end) <= d.base + WINDOW_BYTES)) begin
          second_fix(d, d.l4[j], d.base + int'(d.l4[j].start), d.base + WINDOW_BYTES);
        end else begin
          second_fix(d, d.l4[j], d.base + WINDOW_BYTES, d.l4[j].to_end ? d.length :
                     int'(d.l4[j].range_end));
        end
      end
    end
    for (int i = 0; i < IP4_CHECKS; i++) begin
      int first;
      int length;
      longint total;
      d.ip4[i].valid = ($urandom_range(0, 3) != 0);
      d.ip4[i].stage = STAGE_W'($urandom_range(0, STAGES - 1));
      length = 20 + 4 * $urandom_range(0, 10);
      first = $urandom_range(0, second_win_len_of(d) - length);
      d.ip4[i].start = CURSOR_W'(first);
      d.ip4[i].stop = CURSOR_W'(first + length);
      if ($urandom_range(0, 1) == 0) begin
        first = d.base + first;
        d.bytes[first+10] = 8'h00;
        d.bytes[first+11] = 8'h00;
        total = 0;
        for (int b = first; b < first + length; b += 2) begin
          total += (longint'(d.bytes[b]) << 8) + longint'(d.bytes[b+1]);
        end
        d.bytes[first+10] = 8'(~fold(total) >> 8);
        d.bytes[first+11] = 8'(~fold(total));
      end
    end

    // the address sums the handover forms from the final bytes
    for (int j = 0; j < L4_CHECKS; j++) begin
      if (d.l4[j].ip_before_base) d.l4[j].ip_addr_sum = address_sum(d, d.l4[j]);
    end
    d.outer = random_outer(d.whole);
    return d;
  endfunction

  second_expect_t second_shadow[OUT_AT];
  int             second_checked;
  int             second_pending_low;
  int             second_pending_high;
  int             second_pending_good;
  int             second_before_base;
  int             second_zero;
  int             second_minus_zero;
  int             second_finished[4];
  int             second_outer;
  int             second_topped_up;
  deep_t          second_shadow_packet[OUT_AT];

  // the egress rule: the sums complete to 0xffff and, for a range given by its start, some byte
  // from that start to the range end is not zero
  function automatic logic second_complete(input deep_t d, input l4_part_t got,
                                           input second_l4_t e);
    logic nonzero;
    int   last;
    last = got.to_end ? d.length : int'(got.range_end);
    nonzero = (got.nonzero_from == '0);
    for (int offset = WINDOW_BYTES + int'(got.nonzero_from); offset < last; offset++) begin
      if (packet_byte(d, offset) != 0) nonzero = 1'b1;
    end
    return (fold(longint'(got.sum) + longint'(e.later_sum)) == 'hffff) && nonzero;
  endfunction

  task automatic second_clear();
    for (int i = 0; i < OUT_AT; i++) second_shadow[i] = '0;
  endtask

  task automatic second_check();
    second_expect_t e;
    deep_t          d;
    e = second_shadow[OUT_AT-1];
    d = second_shadow_packet[OUT_AT-1];
    if (second_ip4 !== e.ip4) begin
      errors++;
      if (errors < 20) $display("cycle %0d: second ip4 %h, expected %h", cycle, second_ip4, e.ip4);
    end
    if (second_ip_length !== e.ip_length) begin
      errors++;
      if (errors < 20) begin
        $display("cycle %0d: second ip length %h, expected %h", cycle, second_ip_length,
                 e.ip_length);
      end
    end else if (e.ip_length.pending) begin
      second_outer++;
    end
    for (int j = 0; j < L4_CHECKS; j++) begin
      l4_part_t got;
      got = second_l4[j];
      if (!e.l4[j].pending) begin
        if (got !== e.l4[j].exact) begin
          errors++;
          if (errors < 20) begin
            $display("cycle %0d: second l4 %0d %h, expected %h", cycle, j, got, e.l4[j].exact);
          end
        end else if (e.valid) begin
          second_finished[int'(got.result)]++;
        end
      end else begin
        logic good;
        if (!got.pending || got.result != L4_NONE || got.to_end != e.l4[j].to_end ||
            got.range_end != e.l4[j].range_end || got.nonzero_from != e.l4[j].nonzero_from) begin
          errors++;
          if (errors < 20) begin
            $display("cycle %0d: second l4 %0d %h, expected pending %h", cycle, j, got, e.l4[j]);
          end
        end else begin
          good = second_complete(d, got, e.l4[j]);
          if (good != e.l4[j].good) begin
            errors++;
            if (errors < 20) begin
              $display("cycle %0d: second l4 %0d sum %h from %0d completes to %0b, expected %0b",
                       cycle, j, got.sum, got.nonzero_from, good, e.l4[j].good);
            end
          end else if (got.nonzero_from != '0) begin
            if (e.l4[j].zero) second_zero++;
            if (e.l4[j].good) second_minus_zero++;
          end
          if (got.to_end || got.range_end > 0) begin
            if (e.l4[j].good) second_pending_good++;
          end
        end
      end
    end
    if (e.valid) second_checked++;
  endtask

  task automatic second_drive(input deep_t d, input logic go);
    for (int b = 0; b < WINDOW_BYTES; b++) begin
      second_window[8*b+:8] = 8'(packet_byte(d, d.base + b));
    end
    second_valid = d.valid;
    second_win_len = WIN_LEN_W'(second_win_len_of(d));
    second_whole = d.whole;
    second_base = CURSOR_W'(d.base);
    for (int i = 0; i < IP4_CHECKS; i++) second_ip4_check[i] = d.ip4[i];
    for (int j = 0; j < L4_CHECKS; j++) second_l4_check[j] = d.l4[j];
    second_outer_check = d.outer;
    second_advance = go;
    second_keep = second_shadow[KEEP_AT-1].keep;
    if (go) begin
      for (int i = OUT_AT - 1; i > 0; i--) begin
        second_shadow[i] = second_shadow[i-1];
        second_shadow_packet[i] = second_shadow_packet[i-1];
      end
      second_shadow[0] = second_model(d);
      second_shadow_packet[0] = d;
      if (d.valid) begin
        for (int j = 0; j < L4_CHECKS; j++) begin
          if (second_shadow[0].l4[j].pending) begin
            if (d.base + int'(d.l4[j].start) < WINDOW_BYTES) second_pending_low++;
            else second_pending_high++;
          end
          if (d.l4[j].valid && d.l4[j].ip_before_base && second_shadow[0].l4[j].exact.result ==
              L4_GOOD) begin
            second_before_base++;
          end
        end
      end
    end
  endtask

  function automatic deep_t second_idle();
    deep_t d;
    d.valid = 1'b0;
    d.base = 0;
    d.length = 0;
    d.whole = 1'b0;
    d.tlv_stop = -1;
    for (int b = 0; b < PACKET_BYTES; b++) d.bytes[b] = 8'h00;
    for (int i = 0; i < IP4_CHECKS; i++) d.ip4[i] = '0;
    for (int j = 0; j < L4_CHECKS; j++) d.l4[j] = '0;
    d.outer = '0;
    return d;
  endfunction

  task automatic second_step(input deep_t d, input logic go);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST csum_window FAIL watchdog");
      $fatal(1);
    end
    second_check();
    second_drive(d, go);
  endtask

  // ICMPv4 from a past byte 256 to the end n, the bytes from a on set by pattern
  function automatic deep_t second_icmp(input int a, input int n, input logic to_end,
                                        input int pattern);
    deep_t     d;
    l4_check_t c;
    d = second_idle();
    d.valid = 1'b1;
    d.base = (a - 100 > WINDOW_BYTES) ? WINDOW_BYTES : a - 100;
    d.length = n;
    for (int b = 0; b < n; b++) d.bytes[b] = 8'($urandom());
    for (int b = a; b < n; b++) d.bytes[b] = 8'h00;
    d.bytes[a-1] = 8'hff;
    c = '0;
    c.valid = 1'b1;
    c.kind = CSUM_ICMPV4;
    c.start = CURSOR_W'(a - d.base);
    c.ip_valid = !to_end;
    c.ip_cursor = CURSOR_W'(0);
    c.to_end = to_end;
    c.range_end = to_end ? '0 : IP_END_W'(n);
    case (pattern)
      1: for (int b = WINDOW_BYTES; b < a; b++) d.bytes[b] = 8'h00;
      2: begin
        d.bytes[a]   = 8'hff;
        d.bytes[a+1] = 8'hff;
      end
      3: begin
        d.bytes[n-2] = 8'hff;
        d.bytes[n-1] = 8'hff;
      end
      4: d.bytes[n-1] = 8'h01;
      5: d.bytes[a] = 8'h01;
      6: begin
        for (int b = a; b < n; b++) d.bytes[b] = 8'($urandom());
        second_fix(d, c, a, n);
      end
      default: ;
    endcase
    d.l4[0] = c;
    return d;
  endfunction

  // zero and near-zero ranges with the start at each phase of the egress segments
  task automatic run_second_directed();
    int starts[] = '{257, 258, 259, 300, 301, 382, 383, 384, 385, 386, 447, 448, 449, 503, 504};
    int tails[] = '{1, 2, 127, 128, 300};
    for (int round = 0; round < 2; round++) begin
      foreach (starts[i]) begin
        for (int pattern = 0; pattern < 7; pattern++) begin
          deep_t d;
          int    n;
          n = starts[i] - 100;
          if (n > WINDOW_BYTES) n = WINDOW_BYTES;
          n = n + WINDOW_BYTES + tails[$urandom_range(0, tails.size() - 1)];
          d = second_icmp(starts[i], n, 1'(round), pattern);
          second_step(d, $urandom_range(0, 3) != 0);
        end
      end
    end
    for (int n = 0; n < OUT_AT + 1; n++) second_step(second_idle(), 1'b1);
  endtask

  task automatic run_second();
    deep_t idle;
    idle = second_idle();
    second_checked = 0;
    second_pending_low = 0;
    second_pending_high = 0;
    second_pending_good = 0;
    second_before_base = 0;
    second_zero = 0;
    second_minus_zero = 0;
    second_outer = 0;
    for (int i = 0; i < 4; i++) second_finished[i] = 0;
    for (int n = 0; n < SECOND_PACKETS; n++) begin
      second_step(second_packet(), $urandom_range(0, 4) != 0);
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int n = 0; n < 5; n++) second_step(second_packet(), 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    second_drive(idle, 1'b1);
    second_clear();
    @(negedge clk);
    rst_n = 1'b1;
    if (second_ip4 !== '0 || second_l4 !== '0 || second_ip_length !== '0) begin
      errors++;
      $display("second-pass outputs not cleared by reset");
    end
    for (int n = 0; n < 500; n++) second_step(second_packet(), 1'b1);

    // About one packet in 160 is good with its addresses before the base, too few on some
    // seeds, so packets are drawn on until the floor is met.
    second_topped_up = 0;
    while (second_before_base < MIN_SEEN) begin
      second_step(second_packet(), 1'b1);
      second_topped_up++;
    end
    for (int n = 0; n < OUT_AT + 1; n++) second_step(idle, 1'b1);
    run_second_directed();

    $display("second pass: checked %0d, l4 none %0d good %0d bad %0d unverified %0d",
             second_checked, second_finished[0], second_finished[1], second_finished[2],
             second_finished[3]);
    $display("second pass: pending from below 256 %0d, from 256 on %0d, completing good %0d",
             second_pending_low, second_pending_high, second_pending_good);
    $display("second pass: good with the addresses before the base %0d, %0d packets drawn on",
             second_before_base, second_topped_up);
    $display("second pass: ranges past byte 256 without a pseudo-header, all zero %0d, good %0d",
             second_zero, second_minus_zero);
    $display("second pass: outer ip ends pending %0d", second_outer);
    if (second_finished[1] < MIN_SEEN || second_finished[2] < MIN_SEEN ||
        second_finished[3] < MIN_SEEN || second_pending_low < MIN_SEEN ||
        second_pending_high < MIN_SEEN || second_pending_good < MIN_SEEN ||
        second_before_base < MIN_SEEN || second_zero < MIN_SEEN || second_minus_zero < MIN_SEEN ||
        second_outer < MIN_SEEN)
    begin
      errors++;
      $display("too few of some second-pass result");
    end
  endtask

  initial begin
    packet_t p;
    ip4_result_e [IP4_CHECKS-1:0] want_ip4;
    l4_part_t [L4_CHECKS-1:0] want_l4;
    logic [7:0] tcp_frame[$];
    logic [7:0] udp_frame[$];
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20261221 + 32'(seed) - 1));
    outer_state = outer_state + 32'(seed);
    errors = 0;
    checked = 0;
    cycle = 0;
    seen_pending = 0;
    seen_to_end = 0;
    seen_dropped = 0;
    seen_odd_good = 0;
    seen_outer = 0;
    seen_outer_dropped = 0;
    for (int i = 0; i < 4; i++) begin
      seen_ip4[i] = 0;
      seen_l4[i]  = 0;
    end
    clear_shadow();
    second_clear();
    drive(idle_packet(), 1'b1);
    second_drive(second_idle(), 1'b1);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // TCP over IPv4 and UDP over IPv6, the worked examples of the specification
    tcp_frame = '{
        8'h02,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h02,
        8'h02,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'h08,
        8'h00,
        8'h45,
        8'h00,
        8'h00,
        8'h28,
        8'h00,
        8'h01,
        8'h00,
        8'h00,
        8'h40,
        8'h06,
        8'h8e,
        8'h98,
        8'hc0,
        8'h00,
        8'h02,
        8'h01,
        8'hc6,
        8'h33,
        8'h64,
        8'h02,
        8'h04,
        8'hd2,
        8'h00,
        8'h50,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h50,
        8'h02,
        8'h20,
        8'h00,
        8'h9e,
        8'h88,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00
    };
    udp_frame = '{
        8'h02,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h02,
        8'h02,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'h86,
        8'hdd,
        8'h60,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h0c,
        8'h11,
        8'h40,
        8'h20,
        8'h01,
        8'h0d,
        8'hb8,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h01,
        8'h20,
        8'h01,
        8'h0d,
        8'hb8,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h02,
        8'h13,
        8'h88,
        8'h00,
        8'h35,
        8'h00,
        8'h0c,
        8'h8c,
        8'h9e,
        8'h01,
        8'h02,
        8'h03,
        8'h04
    };

    p = from_hex(tcp_frame, 0);
    p.ip4[0] = make_ip4(1, 14, 34);
    p.l4[0] = make_l4(2, CSUM_TCP, 34, 54, 1'b0, 14);
    want_ip4 = '0;
    want_ip4[0] = IP4_GOOD;
    want_l4 = '0;
    want_l4[0] = finished(L4_GOOD);
    run_directed(p, want_ip4, want_l4, "tcp over ipv4");

    // one byte later every word changes place, and the results stay good
    p = from_hex(tcp_frame, 1);
    p.ip4[1] = make_ip4(3, 15, 35);
    p.l4[1] = make_l4(4, CSUM_TCP, 35, 55, 1'b0, 15);
    want_ip4 = '0;
    want_ip4[1] = IP4_GOOD;
    want_l4 = '0;
    want_l4[1] = finished(L4_GOOD);
    run_directed(p, want_ip4, want_l4, "tcp over ipv4 at an odd offset");

    // a bad header word and a bad TCP word
    p = from_hex(tcp_frame, 0);
    p.bytes[20] = 8'h01;
    p.bytes[40] = 8'h01;
    p.ip4[0] = make_ip4(1, 14, 34);
    p.l4[0] = make_l4(2, CSUM_TCP, 34, 54, 1'b0, 14);
    want_ip4 = '0;
    want_ip4[0] = IP4_BAD;
    want_l4 = '0;
    want_l4[0] = finished(L4_BAD);
    run_directed(p, want_ip4, want_l4, "bad words");

    // a range past the window leaves the lane part: 0x13ae over the TCP bytes plus a
    // pseudo-header of length 266, 0xec51 - 20 + 266 = 0xed47, which folds to 0x00f6
    p = from_hex(tcp_frame, 0);
    p.whole = 1'b0;
    p.win_len = WINDOW_BYTES;
    p.l4[0] = make_l4(2, CSUM_TCP, 34, 300, 1'b0, 14);
    want_ip4 = '0;
    want_l4 = '0;
    want_l4[0].pending = 1'b1;
    want_l4[0].sum = 16'h00f6;
    want_l4[0].range_end = IP_END_W'(300);
    run_directed(p, want_ip4, want_l4, "pending tcp");

    // the range ends in the window, but more of the packet follows
    p.l4[0] = make_l4(2, CSUM_TCP, 34, 54, 1'b0, 14);
    want_l4 = '0;
    want_l4[0] = finished(L4_UNVERIFIED);
    run_directed(p, want_ip4, want_l4, "trailer past the window");

    p = from_hex(udp_frame, 0);
    p.l4[0] = make_l4(2, CSUM_UDP, 54, 66, 1'b1, 14);
    want_ip4 = '0;
    want_l4 = '0;
    want_l4[0] = finished(L4_GOOD);
    run_directed(p, want_ip4, want_l4, "udp over ipv6");

    // the packet ends before the range
    p.l4[0].range_end = IP_END_W'(67);
    want_l4[0] = finished(L4_UNVERIFIED);
    run_directed(p, want_ip4, want_l4, "short packet");

    // a zero header sums to 0x0000, which is not 0xffff
    p = idle_packet();
    p.valid = 1'b1;
    p.whole = 1'b1;
    p.win_len = 100;
    p.ip4[0] = make_ip4(0, 10, 30);
    want_ip4 = '0;
    want_ip4[0] = IP4_BAD;
    want_l4 = '0;
    run_directed(p, want_ip4, want_l4, "zero header");

    // a TLV stop at stage 1 drops the checks of later nodes
    p = from_hex(tcp_frame, 0);
    p.ip4[0] = make_ip4(1, 14, 34);
    p.l4[0] = make_l4(2, CSUM_TCP, 34, 54, 1'b0, 14);
    p.tlv_stop = 1;
    want_ip4 = '0;
    want_ip4[0] = IP4_GOOD;
    want_l4 = '0;
    run_directed(p, want_ip4, want_l4, "tlv stop");

    // an outer ip end of a packet longer than the window goes out as it came, at the stop stage
    // and before it, and a node past a TLV stop sets none
    p = from_hex(tcp_frame, 0);
    p.whole = 1'b0;
    p.win_len = WINDOW_BYTES;
    p.outer = '{valid: 1'b1, stage: STAGE_W'(1), ip_end: IP_END_W'(1014)};
    run_outer(p, '{pending: 1'b1, ip_end: IP_END_W'(1014)}, "outer ip end");
    p.tlv_stop = 1;
    run_outer(p, '{pending: 1'b1, ip_end: IP_END_W'(1014)}, "outer ip end at the tlv stop");
    p.outer.stage = STAGE_W'(2);
    run_outer(p, '{pending: 1'b0, ip_end: '0}, "outer ip end past the tlv stop");
    p.tlv_stop = -1;
    p.outer.ip_end = IP_END_W'((1 << IP_END_W) - 1);
    run_outer(p, '{pending: 1'b1, ip_end: IP_END_W'((1 << IP_END_W) - 1)}, "largest outer ip end");
    p.valid = 1'b0;
    run_outer(p, '{pending: 1'b0, ip_end: '0}, "outer ip end without a packet");

    // random traffic with stalls
    for (int n = 0; n < RANDOM_PACKETS; n++) begin
      logic go;
      go = ($urandom_range(0, 4) != 0);
      step(random_packet(), go);
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int n = 0; n < 5; n++) step(random_packet(), 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    drive(idle_packet(), 1'b1);
    clear_shadow();
    @(negedge clk);
    rst_n = 1'b1;
    if (ip4 !== '0 || l4 !== '0 || ip_length !== '0) begin
      errors++;
      $display("outputs not cleared by reset");
    end
    for (int n = 0; n < 500; n++) step(random_packet(), 1'b1);
    flush();

    // the second-pass window, with the first DUT idle
    run_second();

    $display("checked %0d packets: ip4 none %0d good %0d bad %0d", checked, seen_ip4[0],
             seen_ip4[1], seen_ip4[2]);
    $display("l4 none %0d good %0d bad %0d unverified %0d pending %0d (to end %0d)", seen_l4[0],
             seen_l4[1], seen_l4[2], seen_l4[3], seen_pending, seen_to_end);
    $display("dropped by a tlv stop %0d, good at an odd start %0d", seen_dropped, seen_odd_good);
    $display("outer ip ends pending %0d, dropped by a tlv stop %0d", seen_outer,
             seen_outer_dropped);
    if (seen_ip4[1] < MIN_SEEN || seen_ip4[2] < MIN_SEEN || seen_l4[1] < MIN_SEEN ||
        seen_l4[2] < MIN_SEEN || seen_l4[3] < MIN_SEEN || seen_pending < MIN_SEEN ||
        seen_to_end < MIN_SEEN || seen_dropped < MIN_SEEN || seen_odd_good < MIN_SEEN ||
        seen_outer < MIN_SEEN || seen_outer_dropped < MIN_SEEN) begin
      errors++;
      $display("too few of some result");
    end

    if (errors == 0 && checked > RANDOM_PACKETS / 2) begin
      $display("TEST csum_window PASS");
      $finish;
    end else begin
      $display("TEST csum_window FAIL %0d mismatches, %0d packets checked", errors, checked);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST csum_window FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
