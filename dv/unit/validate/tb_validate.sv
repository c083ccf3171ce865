module tb_validate;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  localparam int HEAD_BYTES = 40;
  localparam int VALIDATORS = 8;
  localparam int MOST_RULES = 4;
  localparam int RANDOM_VECTORS = 300000;
  localparam int MIN_SEEN = 20;
  localparam int SHOW_CASES = 12;
  localparam int PACKET_END_MAX = 2 ** PKT_CURSOR_W - 1;
  localparam int IP_END_MAX = 2 ** IP_END_W - 1;

  // states of the current ip layer
  localparam int LAYER_ABSENT = 0;
  localparam int LAYER_USABLE = 1;
  localparam int LAYER_FRAGMENTED = 2;
  localparam int LAYER_END_UNKNOWN = 3;
  localparam int LAYER_BOTH = 4;

  localparam int CURSORS[8] = '{0, 1, 14, 34, 255, 256, 511, 512};
  localparam int IPV4_TOTALS[6] = '{20, 24, 60, 489, 1500, 65535};
  localparam int IPV6_PAYLOADS[6] = '{1, 20, 216, 471, 1460, 65535};
  localparam int UDP_LENGTHS[7] = '{8, 9, 20, 248, 249, 1480, 65535};
  localparam int VXLAN_RESERVED[4] = '{1, 2, 3, 7};

  logic                                    clk;
  logic                  [HEAD_BYTES-1:0][7:0] head;
  validator_e                              validator;
  logic                  [PKT_CURSOR_W-1:0] packet_cursor;
  ip_layer_t                               ip;
  logic                                    whole;
  logic                  [PKT_CURSOR_W-1:0] packet_end;
  logic                                    fail;
  logic                  [      RULE_W-1:0] rule;
  logic                                    outer;
  logic                  [    IP_END_W-1:0] ip_end;

  rpe_validate u_dut (
      .head         (head),
      .validator    (validator),
      .packet_cursor(packet_cursor),
      .ip           (ip),
      .whole        (whole),
      .packet_end   (packet_end),
      .fail         (fail),
      .rule         (rule),
      .outer        (outer),
      .ip_end       (ip_end)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct {
    logic [HEAD_BYTES-1:0][7:0] head;
    validator_e                 validator;
    logic [PKT_CURSOR_W-1:0]    cursor;
    ip_layer_t                  ip;
    logic                       whole;
    logic [PKT_CURSOR_W-1:0]    packet_end;
    string                      name;
  } vector_t;

  typedef struct packed {
    logic                fail;
    logic [RULE_W-1:0]   rule;
    logic                outer;
    logic [IP_END_W-1:0] ip_end;
  } result_t;

  // reference model, written from the rule list of the specification

  function automatic int field16(input vector_t v, input int offset);
    return int'({v.head[offset], v.head[offset+1]});
  endfunction

  function automatic logic end_usable(input ip_layer_t layer);
    return layer.valid && !layer.fragmented && !layer.end_unknown;
  endfunction

  // the enclosing layer's end when there is one, else the packet end of a packet held whole
  function automatic logic past_end(input vector_t v, input int own_end);
    if (v.ip.valid) return end_usable(v.ip) && own_end > int'(v.ip.ip_end);
    return v.whole && own_end > int'(v.packet_end);
  endfunction

  function automatic logic loopback(input vector_t v, input int first);
    for (int i = first; i < first + 15; i++) begin
      if (v.head[i] != 8'h00) return 1'b0;
    end
    return v.head[first+15] == 8'h01;
  endfunction

  function automatic result_t model(input vector_t v);
    result_t result;
    int      a;
    int      length;
    int      own_end;
    int      failed;
    a = int'(v.cursor);
    result = '0;
    failed = 0;
    case (v.validator)
      VALID_IPV4: begin
        length = field16(v, 2);
        own_end = a + length;
        if (v.head[0][7:4] != 4'd4) failed = 1;
        else if (v.head[0][3:0] < 4'd5) failed = 2;
        else if (length < 4 * int'(v.head[0][3:0])) failed = 3;
        else if (past_end(v, own_end)) failed = 4;
        result.outer = !v.ip.valid && !v.whole;
        result.ip_end = IP_END_W'(own_end);
      end
      VALID_IPV6: begin
        length = field16(v, 4);
        own_end = a + 40 + length;
        if (v.head[0][7:4] != 4'd6) failed = 1;
        else if (v.head[8] == 8'hff || loopback(v, 8)) failed = 2;
        else if (loopback(v, 24) || (v.head[24] == 8'hff && v.head[25][3:0] <= 4'd1)) failed = 3;
        else if (length != 0 && past_end(v, own_end)) failed = 4;
        result.outer = length != 0 && !v.ip.valid && !v.whole;
        result.ip_end = IP_END_W'(own_end);
      end
      VALID_TCP: begin
        length = 4 * int'(v.head[12][7:4]);
        if (v.head[12][7:4] < 4'd5) failed = 1;
        else if (end_usable(v.ip) && a + length > int'(v.ip.ip_end)) failed = 2;
      end
      VALID_UDP: begin
        length = field16(v, 4);
        if (v.ip.valid && v.ip.ipv6 && length == 0) failed = 0;
        else if (length < 8) failed = 1;
        else if (end_usable(v.ip) && a + length > int'(v.ip.ip_end)) failed = 2;
      end
      VALID_GRE: begin
        if (v.head[1][2:0] != 3'd0) failed = 1;
        else if (v.head[0][6]) failed = 2;
      end
      VALID_VXLAN: begin
        if (!v.head[0][3]) failed = 1;
        else if ((v.head[0] & 8'hf7) != 8'h00 || v.head[1] != 8'h00 || v.head[2] != 8'h00 ||
                 v.head[3] != 8'h00 || v.head[7] != 8'h00) failed = 2;
      end
      VALID_GENEVE: begin
        if (v.head[0][7:6] != 2'd0) failed = 1;
      end
      default: ;
    endcase
    result.fail = failed != 0;
    result.rule = RULE_W'(failed);
    return result;
  endfunction

  function automatic int rules_of(input int kind);
    case (kind)
      int'(VALID_IPV4), int'(VALID_IPV6): return 4;
      int'(VALID_TCP), int'(VALID_UDP), int'(VALID_GRE), int'(VALID_VXLAN): return 2;
      int'(VALID_GENEVE): return 1;
      default: return 0;
    endcase
  endfunction

  function automatic string name_of(input int kind);
    validator_e value;
    value = validator_e'(kind);
    return value.name();
  endfunction

  // the end that the last rule compares, -1 for a validator without one
  function automatic int checked_end(input vector_t v);
    case (v.validator)
      VALID_IPV4: return int'(v.cursor) + field16(v, 2);
      VALID_IPV6: return int'(v.cursor) + 40 + field16(v, 4);
      VALID_TCP: return int'(v.cursor) + 4 * int'(v.head[12][7:4]);
      VALID_UDP: return int'(v.cursor) + field16(v, 4);
      default: return -1;
    endcase
  endfunction

  // scoreboard

  int      cycle;
  int      errors;
  int      model_errors;
  int      assert_fails;
  int      checks;
  int      directed_checks;
  logic    checking;
  int      seen_fail         [VALIDATORS][MOST_RULES+1];
  int      seen_pass         [VALIDATORS];
  int      seen_end_enclosing[VALIDATORS];
  int      seen_end_whole    [VALIDATORS];
  int      seen_at_enclosing [VALIDATORS];
  int      seen_at_whole     [VALIDATORS];
  int      seen_end_skipped  [VALIDATORS];
  int      seen_outer        [VALIDATORS][2];
  int      seen_jumbo;
  int      seen_udp_zero;
  int      seen_short;

  function automatic string describe(input vector_t v);
    string text;
    int    reads;
    reads = int'(validator_min_len(v.validator));
    text = $sformatf(
        "%s: validator %s, cursor %0d, ip valid %0b ipv6 %0b fragmented %0b end_unknown %0b end %0d, whole %0b, packet end %0d, head ",
        v.name, v.validator.name(), v.cursor, v.ip.valid, v.ip.ipv6, v.ip.fragmented,
        v.ip.end_unknown, v.ip.ip_end, v.whole, v.packet_end);
    for (int i = 0; i < reads; i++) text = {text, $sformatf("%02h", v.head[i])};
    return text;
  endfunction

  function automatic string show(input result_t r);
    return $sformatf("fail %0b rule %0d outer %0b ip_end %0d", r.fail, r.rule, r.outer, r.ip_end);
  endfunction

  task automatic count(input vector_t v, input result_t want);
    int kind;
    int end_value;
    logic earlier_pass;
    kind = int'(v.validator);
    end_value = checked_end(v);
    if (want.fail) seen_fail[kind][int'(want.rule)]++;
    else seen_pass[kind]++;
    if (kind == int'(VALID_IPV4) || kind == int'(VALID_IPV6)) begin
      if (want.outer) seen_outer[kind][want.fail]++;
    end
    if (end_value < 0) return;

    // the end rule is the last, so it decides only when every earlier rule passed
    earlier_pass = !want.fail || int'(want.rule) == rules_of(kind);
    if (!earlier_pass) return;
    if (kind == int'(VALID_IPV6) && field16(v, 4) == 0) begin
      if (end_usable(v.ip) && end_value > int'(v.ip.ip_end)) seen_jumbo++;
      if (!v.ip.valid && v.whole && end_value > int'(v.packet_end)) seen_jumbo++;
      return;
    end
    if (kind == int'(VALID_UDP) && v.ip.valid && v.ip.ipv6 && field16(v, 4) == 0) begin
      seen_udp_zero++;
      return;
    end
    if (v.ip.valid) begin
      if (end_usable(v.ip) && end_value > int'(v.ip.ip_end)) seen_end_enclosing[kind]++;
      if (end_usable(v.ip) && end_value == int'(v.ip.ip_end)) seen_at_enclosing[kind]++;
      if (!end_usable(v.ip) && end_value > int'(v.ip.ip_end)) seen_end_skipped[kind]++;
    end else if (v.whole) begin
      if (end_value > int'(v.packet_end)) seen_end_whole[kind]++;
      if (end_value == int'(v.packet_end)) seen_at_whole[kind]++;
    end
  endtask

  task automatic apply(input vector_t v);
    result_t want;
    result_t seen;
    @(negedge clk);
    cycle++;
    head = v.head;
    validator = v.validator;
    packet_cursor = v.cursor;
    ip = v.ip;
    whole = v.whole;
    packet_end = v.packet_end;
    checking = 1'b1;
    #1;
    want = model(v);
    seen = {fail, rule, outer, ip_end};
    count(v, want);
    checks++;
    if (seen !== want) begin
      errors++;
      if (errors <= SHOW_CASES) begin
        $display("cycle %0d: %s: expected %s, seen %s", cycle, describe(v), show(want), show(seen));
      end
    end
  endtask

  // a directed case states its rule and outer flag by hand, and the model must agree
  task automatic directed(input vector_t v, input int want_rule, input logic want_outer);
    result_t want;
    want = model(v);
    if (int'(want.rule) != want_rule || want.outer != want_outer) begin
      model_errors++;
      $display("model: %s gives rule %0d outer %0b, stated %0d %0b", describe(v), want.rule,
               want.outer, want_rule, want_outer);
    end
    directed_checks++;
    apply(v);
  endtask

  // stimulus

  function automatic ip_layer_t random_layer();
    logic [63:0] bits;
    bits = {$urandom(), $urandom()};
    return bits[$bits(ip_layer_t)-1:0];
  endfunction

  function automatic vector_t with_layer(input vector_t v, input int state, input int layer_end);
    v.ip = random_layer();
    v.ip.valid = state != 0;
    v.ip.fragmented = state == 2 || state == 4;
    v.ip.end_unknown = state == 3 || state == 4;
    v.ip.ip_end = IP_END_W'(layer_end);
    return v;
  endfunction

  // a header that passes every rule, unread bytes random, outermost and not held whole
  function automatic vector_t base(input validator_e kind, input string name);
    vector_t v;
    for (int i = 0; i < HEAD_BYTES; i++) v.head[i] = 8'($urandom());
    v.validator = kind;
    v.cursor = PKT_CURSOR_W'(14);
    v = with_layer(v, LAYER_ABSENT, $urandom_range(0, IP_END_MAX));
    v.whole = 1'b0;
    v.packet_end = PKT_CURSOR_W'(WINDOW_BYTES);
    v.name = name;
    case (kind)
      VALID_IPV4: begin
        v.head[0] = 8'h45;
        v.head[2] = 8'h00;
        v.head[3] = 8'd20;
      end
      VALID_IPV6: begin
        v.head[0] = 8'h60;
        v.head[4] = 8'h00;
        v.head[5] = 8'd20;
        for (int i = 8; i < 40; i++) v.head[i] = 8'h00;
        v.head[8] = 8'h20;
        v.head[9] = 8'h01;
        v.head[10] = 8'h0d;
        v.head[11] = 8'hb8;
        v.head[23] = 8'h10;
        for (int i = 0; i < 4; i++) v.head[24+i] = v.head[8+i];
        v.head[39] = 8'h20;
      end
      VALID_TCP: v.head[12] = 8'h50;
      VALID_UDP: begin
        v.head[4] = 8'h00;
        v.head[5] = 8'd20;
      end
      VALID_GRE: begin
        v.head[0] = 8'h00;
        v.head[1] = 8'h00;
      end
      VALID_VXLAN: begin
        v.head[0] = 8'h08;
        v.head[1] = 8'h00;
        v.head[2] = 8'h00;
        v.head[3] = 8'h00;
        v.head[7] = 8'h00;
      end
      VALID_GENEVE: v.head[0] = 8'h00;
      default: ;
    endcase
    return v;
  endfunction

  function automatic vector_t ipv4(input int version, input int ihl, input int total,
                                   input string name);
    vector_t v;
    v = base(VALID_IPV4, name);
    v.head[0] = {4'(version), 4'(ihl)};
    v.head[2] = 8'(total >> 8);
    v.head[3] = 8'(total);
    return v;
  endfunction

  function automatic vector_t ipv6(input int payload, input string name);
    vector_t v;
    v = base(VALID_IPV6, name);
    v.head[4] = 8'(payload >> 8);
    v.head[5] = 8'(payload);
    return v;
  endfunction

  function automatic vector_t tcp(input int offset, input string name);
    vector_t v;
    v = base(VALID_TCP, name);
    v.head[12] = {4'(offset), v.head[12][3:0]};
    return v;
  endfunction

  function automatic vector_t udp(input int length, input string name);
    vector_t v;
    v = base(VALID_UDP, name);
    v.head[4] = 8'(length >> 8);
    v.head[5] = 8'(length);
    return v;
  endfunction

  function automatic vector_t address(input vector_t v, input int first,
                                      input logic [127:0] value);
    for (int i = 0; i < 16; i++) v.head[first+i] = value[127-8*i-:8];
    return v;
  endfunction

  // the end rule at and one past its bound, against each kind of current ip layer
  task automatic run_ends(input vector_t v, input int end_rule, input logic outer_kind);
    int      bound;
    int      end_value;
    logic    packet_rule;
    string   name;
    vector_t probe;
    end_value = checked_end(v);
    packet_rule = v.validator == VALID_IPV4 || v.validator == VALID_IPV6;
    name = v.name;

    for (int layer_ipv6 = 0; layer_ipv6 < 2; layer_ipv6++) begin
      for (int held = 0; held < 2; held++) begin
        probe = with_layer(v, LAYER_USABLE, end_value);
        probe.ip.ipv6 = 1'(layer_ipv6);
        probe.whole = 1'(held);
        probe.packet_end = '0;
        probe.name = {name, ", at the enclosing end"};
        directed(probe, 0, 1'b0);
        if (end_value > 0) begin
          probe.ip.ip_end = IP_END_W'(end_value - 1);
          probe.name = {name, ", one past the enclosing end"};
          directed(probe, end_rule, 1'b0);
          probe.ip.ip_end = '0;
          probe.name = {name, ", enclosing end 0"};
          directed(probe, end_rule, 1'b0);
        end
        for (int state = LAYER_FRAGMENTED; state <= LAYER_BOTH; state++) begin
          probe = with_layer(v, state, end_value > 0 ? end_value - 1 : 0);
          probe.ip.ipv6 = 1'(layer_ipv6);
          probe.whole = 1'(held);
          probe.packet_end = '0;
          probe.name = $sformatf("%s, past the end of a layer in state %0d", name, state);
          directed(probe, 0, 1'b0);
        end
      end
    end

    // outermost, held whole or not
    for (int held = 0; held < 2; held++) begin
      probe = with_layer(v, LAYER_ABSENT, end_value > 0 ? end_value - 1 : 0);
      probe.whole = 1'(held);
      if (end_value <= PACKET_END_MAX) begin
        probe.packet_end = PKT_CURSOR_W'(end_value);
        probe.name = {name, ", outermost, at the packet end"};
        directed(probe, 0, outer_kind && held == 0);
      end
      bound = end_value > PACKET_END_MAX ? PACKET_END_MAX : end_value - 1;
      if (bound >= 0) begin
        probe.packet_end = PKT_CURSOR_W'(bound);
        probe.name = {name, ", outermost, past the packet end"};
        directed(probe, (held != 0 && packet_rule) ? end_rule : 0, outer_kind && held == 0);
        probe.packet_end = '0;
        probe.name = {name, ", outermost, packet end 0"};
        directed(probe, (held != 0 && packet_rule) ? end_rule : 0, outer_kind && held == 0);
      end
    end
  endtask

  task automatic run_ipv4();
    vector_t v;
    for (int version = 0; version < 16; version++) begin
      directed(ipv4(version, 5, 20, $sformatf("ipv4 version %0d", version)), version == 4 ? 0 : 1,
               1'b1);
    end
    for (int ihl = 0; ihl < 16; ihl++) begin
      directed(ipv4(4, ihl, 60, $sformatf("ipv4 ihl %0d", ihl)), ihl < 5 ? 2 : 0, 1'b1);
      directed(ipv4(4, ihl, 4 * ihl, $sformatf("ipv4 ihl %0d, total length 4*ihl", ihl)),
               ihl < 5 ? 2 : 0, 1'b1);
      if (ihl > 0) begin
        directed(ipv4(4, ihl, 4 * ihl - 1, $sformatf("ipv4 ihl %0d, total length 4*ihl-1", ihl)),
                 ihl < 5 ? 2 : 3, 1'b1);
      end
    end
    directed(ipv4(4, 5, 0, "ipv4 total length 0"), 3, 1'b1);
    directed(ipv4(4, 5, 65535, "ipv4 total length 65535"), 0, 1'b1);

    // first failing rule
    v = with_layer(ipv4(6, 0, 0, "ipv4 version 6, ihl 0, total length 0, end 0"), LAYER_USABLE, 0);
    directed(v, 1, 1'b0);
    v = with_layer(ipv4(4, 4, 0, "ipv4 ihl 4, total length 0, end 0"), LAYER_USABLE, 0);
    directed(v, 2, 1'b0);
    v = with_layer(ipv4(4, 6, 23, "ipv4 ihl 6, total length 23, end 0"), LAYER_USABLE, 0);
    directed(v, 3, 1'b0);

    // outer flag regardless of the result
    for (int held = 0; held < 2; held++) begin
      v = ipv4(5, 5, 20, "ipv4 version 5, outermost");
      v.whole = 1'(held);
      directed(v, 1, held == 0);
      v = ipv4(4, 5, 65535, "ipv4 outermost, far past the packet end");
      v.whole = 1'(held);
      v.packet_end = PKT_CURSOR_W'(PACKET_END_MAX);
      directed(v, held != 0 ? 4 : 0, held == 0);
    end

    foreach (CURSORS[c]) begin
      foreach (IPV4_TOTALS[t]) begin
        v = ipv4(4, IPV4_TOTALS[t] < 24 ? 5 : 6, IPV4_TOTALS[t],
                 $sformatf("ipv4 cursor %0d total length %0d", CURSORS[c], IPV4_TOTALS[t]));
        v.cursor = PKT_CURSOR_W'(CURSORS[c]);
        run_ends(v, 4, 1'b1);
      end
    end
  endtask

  task automatic run_ipv6();
    vector_t        v;
    logic   [127:0] value;
    for (int version = 0; version < 16; version++) begin
      v = ipv6(20, $sformatf("ipv6 version %0d", version));
      v.head[0] = {4'(version), v.head[0][3:0]};
      directed(v, version == 6 ? 0 : 1, 1'b1);
    end

    // source
    for (int kind = 0; kind < 2; kind++) begin
      int   first;
      int   loop_rule;
      first = kind == 0 ? 8 : 24;
      loop_rule = kind == 0 ? 2 : 3;
      directed(address(ipv6(20, "ipv6 address ::1"), first, 128'h1), loop_rule, 1'b1);
      directed(address(ipv6(20, "ipv6 address ::"), first, 128'h0), 0, 1'b1);
      directed(address(ipv6(20, "ipv6 address ::2"), first, 128'h2), 0, 1'b1);
      directed(address(ipv6(20, "ipv6 address ::ffff:127.0.0.1"), first,
                       128'hffff_7f00_0001), 0, 1'b1);
      directed(address(ipv6(20, "ipv6 address fe80::1"), first,
                       {16'hfe80, 112'h1}), 0, 1'b1);
      for (int b = 0; b < 8; b++) begin
        value = 128'h1;
        value[8+b] = 1'b1;
        directed(address(ipv6(20, $sformatf("ipv6 address ::1 with bit %0d", 8 + b)), first,
                         value), 0, 1'b1);
        value = 128'h1 << b;
        directed(address(ipv6(20, $sformatf("ipv6 address, bit %0d alone", b)), first, value),
                 b == 0 ? loop_rule : 0, 1'b1);
      end
      for (int i = 0; i < 15; i++) begin
        value = 128'h1;
        value[127-8*i-:8] = 8'($urandom_range(1, 254));
        directed(address(ipv6(20, $sformatf("ipv6 address ::1 with byte %0d set", i)), first,
                         value), 0, 1'b1);
      end
      for (int low = 0; low < 256; low++) begin
        value = 128'(low);
        directed(address(ipv6(20, $sformatf("ipv6 address ::%0h", low)), first, value),
                 low == 1 ? loop_rule : 0, 1'b1);
      end
    end
    for (int second = 0; second < 256; second += 17) begin
      value = {8'hff, 8'(second), 112'h0};
      v = address(ipv6(20, $sformatf("ipv6 source ff%02h::", second)), 8, value);
      directed(v, 2, 1'b1);
    end
    v = address(ipv6(20, "ipv6 source fe00::"), 8, {8'hfe, 120'h0});
    directed(v, 0, 1'b1);
    v = address(ipv6(20, "ipv6 source 7f00::"), 8, {8'h7f, 120'h0});
    directed(v, 0, 1'b1);

    // destination multicast, every flags and scope nibble
    for (int second = 0; second < 256; second++) begin
      value = {8'hff, 8'(second), 112'h1};
      v = address(ipv6(20, $sformatf("ipv6 destination ff%02h::1", second)), 24, value);
      directed(v, (second % 16) <= 1 ? 3 : 0, 1'b1);
      value[127-:8] = 8'hfe;
      v = address(ipv6(20, $sformatf("ipv6 destination fe%02h::1", second)), 24, value);
      directed(v, 0, 1'b1);
    end

    // first failing rule
    v = address(ipv6(20, "ipv6 version 4, source ff02::1"), 8, {16'hff02, 112'h1});
    v.head[0] = 8'h40;
    directed(v, 1, 1'b1);
    v = address(ipv6(20, "ipv6 source ff02::1, destination ::1"), 8, {16'hff02, 112'h1});
    v = address(v, 24, 128'h1);
    directed(v, 2, 1'b1);
    v = address(ipv6(20, "ipv6 destination ::1, past the enclosing end"), 24, 128'h1);
    v = with_layer(v, LAYER_USABLE, 0);
    directed(v, 3, 1'b0);
    v = address(ipv6(20, "ipv6 destination ff01::, past the packet end"), 24, {16'hff01, 112'h0});
    v.whole = 1'b1;
    v.packet_end = '0;
    directed(v, 3, 1'b0);

    // payload length 0 is checked against no end and makes no outer check
    for (int held = 0; held < 2; held++) begin
      foreach (CURSORS[c]) begin
        v = ipv6(0, $sformatf("ipv6 payload length 0, cursor %0d", CURSORS[c]));
        v.cursor = PKT_CURSOR_W'(CURSORS[c]);
        v.whole = 1'(held);
        v.packet_end = '0;
        directed(v, 0, 1'b0);
        for (int state = LAYER_USABLE; state <= LAYER_BOTH; state++) begin
          v = with_layer(v, state, 0);
          directed(v, 0, 1'b0);
        end
        v = with_layer(v, LAYER_ABSENT, 0);
        v.head[0] = 8'h70;
        v.name = "ipv6 payload length 0, version 7";
        directed(v, 1, 1'b0);
      end
    end

    foreach (CURSORS[c]) begin
      foreach (IPV6_PAYLOADS[p]) begin
        v = ipv6(IPV6_PAYLOADS[p],
                 $sformatf("ipv6 cursor %0d payload length %0d", CURSORS[c], IPV6_PAYLOADS[p]));
        v.cursor = PKT_CURSOR_W'(CURSORS[c]);
        run_ends(v, 4, 1'b1);
      end
    end
  endtask

  task automatic run_tcp();
    vector_t v;
    for (int offset = 0; offset < 16; offset++) begin
      for (int low = 0; low < 16; low += 15) begin
        v = tcp(offset, $sformatf("tcp data offset %0d", offset));
        v.head[12][3:0] = 4'(low);
        directed(v, offset < 5 ? 1 : 0, 1'b0);
      end
    end
    v = with_layer(tcp(4, "tcp data offset 4, enclosing end 0"), LAYER_USABLE, 0);
    directed(v, 1, 1'b0);
    v = tcp(4, "tcp data offset 4, held whole");
    v.whole = 1'b1;
    directed(v, 1, 1'b0);
    foreach (CURSORS[c]) begin
      for (int offset = 4; offset < 16; offset++) begin
        v = tcp(offset, $sformatf("tcp cursor %0d data offset %0d", CURSORS[c], offset));
        v.cursor = PKT_CURSOR_W'(CURSORS[c]);
        if (offset < 5) begin
          v.whole = 1'b1;
          v.packet_end = '0;
          directed(v, 1, 1'b0);
        end else begin
          run_ends(v, 2, 1'b0);
        end
      end
    end
  endtask

  task automatic run_udp();
    vector_t v;
    for (int length = 0; length < 10; length++) begin
      directed(udp(length, $sformatf("udp length %0d, outermost", length)), length < 8 ? 1 : 0,
               1'b0);
      for (int layer_ipv6 = 0; layer_ipv6 < 2; layer_ipv6++) begin
        for (int state = LAYER_ABSENT; state <= LAYER_BOTH; state++) begin
          v = with_layer(udp(length, $sformatf("udp length %0d over layer ipv6 %0d state %0d",
                                               length, layer_ipv6, state)), state, 0);
          v.ip.ipv6 = 1'(layer_ipv6);
          v.whole = 1'b1;
          v.packet_end = '0;
          if (length == 0 && layer_ipv6 == 1 && state != LAYER_ABSENT) begin
            directed(v, 0, 1'b0);
          end else if (length < 8) begin
            directed(v, 1, 1'b0);
          end else begin
            directed(v, state == LAYER_USABLE ? 2 : 0, 1'b0);
          end
        end
      end
    end
    v = with_layer(udp(0, "udp length 0 over ipv6, enclosing end far below"), LAYER_USABLE, 1);
    v.ip.ipv6 = 1'b1;
    directed(v, 0, 1'b0);
    foreach (CURSORS[c]) begin
      foreach (UDP_LENGTHS[l]) begin
        v = udp(UDP_LENGTHS[l], $sformatf("udp cursor %0d length %0d", CURSORS[c], UDP_LENGTHS[l]));
        v.cursor = PKT_CURSOR_W'(CURSORS[c]);
        run_ends(v, 2, 1'b0);
      end
    end
  endtask

  task automatic run_gre();
    vector_t v;
    for (int version = 0; version < 8; version++) begin
      for (int routing = 0; routing < 2; routing++) begin
        v = base(VALID_GRE, $sformatf("gre version %0d routing %0d", version, routing));
        v.head[1][2:0] = 3'(version);
        v.head[0][6] = 1'(routing);
        directed(v, version != 0 ? 1 : (routing != 0 ? 2 : 0), 1'b0);
      end
    end
    for (int value = 0; value < 256; value++) begin
      v = base(VALID_GRE, $sformatf("gre first byte %02h", value));
      v.head[0] = 8'(value);
      directed(v, v.head[0][6] ? 2 : 0, 1'b0);
      v = base(VALID_GRE, $sformatf("gre second byte %02h", value));
      v.head[1] = 8'(value);
      directed(v, v.head[1][2:0] != 0 ? 1 : 0, 1'b0);
    end
  endtask

  task automatic run_vxlan();
    vector_t v;
    for (int value = 0; value < 256; value++) begin
      v = base(VALID_VXLAN, $sformatf("vxlan flags %02h", value));
      v.head[0] = 8'(value);
      directed(v, !v.head[0][3] ? 1 : ((value & 'hf7) != 0 ? 2 : 0), 1'b0);
    end
    foreach (VXLAN_RESERVED[r]) begin
      for (int b = 0; b < 8; b++) begin
        for (int flag = 0; flag < 2; flag++) begin
          v = base(VALID_VXLAN, $sformatf("vxlan byte %0d bit %0d, i flag %0d", VXLAN_RESERVED[r],
                                          b, flag));
          v.head[0] = flag != 0 ? 8'h08 : 8'h00;
          v.head[VXLAN_RESERVED[r]][b] = 1'b1;
          directed(v, flag != 0 ? 2 : 1, 1'b0);
        end
      end
    end
    for (int i = 4; i < 7; i++) begin
      v = base(VALID_VXLAN, $sformatf("vxlan network identifier byte %0d all ones", i));
      v.head[i] = 8'hff;
      directed(v, 0, 1'b0);
    end
  endtask

  task automatic run_geneve();
    vector_t v;
    for (int value = 0; value < 256; value++) begin
      v = base(VALID_GENEVE, $sformatf("geneve first byte %02h", value));
      v.head[0] = 8'(value);
      directed(v, value >= 64 ? 1 : 0, 1'b0);
    end
  endtask

  // headers that would fail every other validator, under none
  task automatic run_none();
    vector_t v;
    for (int n = 0; n < 200; n++) begin
      v = base(VALID_NONE, "no validator");
      for (int i = 0; i < HEAD_BYTES; i++) v.head[i] = (n % 2 == 0) ? 8'hff : 8'h00;
      v = with_layer(v, n % 5, 0);
      v.whole = 1'(n % 3 == 0);
      v.packet_end = '0;
      v.cursor = PKT_CURSOR_W'(CURSORS[n%8]);
      directed(v, 0, 1'b0);
    end
  endtask

  // random vectors near the bounds of every rule

  function automatic int near(input int value);
    case ($urandom_range(0, 9))
      0, 1, 2: return value;
      3, 4: return value - 1;
      5: return value + 1;
      6: return value + $urandom_range(2, 64);
      7: return value - $urandom_range(2, 64);
      default: return -1;
    endcase
  endfunction

  function automatic int pick_length(input int bound);
    case ($urandom_range(0, 11))
      0, 1: return bound - 1;
      2, 3: return bound;
      4: return bound + 1;
      5: return 0;
      6: return 65535;
      7: return $urandom_range(0, 65535);
      default: return $urandom_range(0, 600);
    endcase
  endfunction

  function automatic logic [127:0] random_address(input logic destination);
    logic [127:0] value;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    case ($urandom_range(0, 11))
      0, 1: value = 128'h1;
      2: value = '0;
      3: value = 128'h1 | (128'h1 << $urandom_range(1, 127));
      4, 5: value[127-:8] = 8'hff;
      6: value[127-:16] = {8'hff, 4'($urandom()), 4'($urandom_range(0, 2))};
      7: value = 128'($urandom_range(0, 3));
      default: if (value[127-:8] == 8'hff && $urandom_range(0, 1) == 0) value[127-:8] = 8'h20;
    endcase
    if (!destination && value[127-:8] == 8'hff && $urandom_range(0, 3) != 0) value[127-:8] = 8'hfd;
    return value;
  endfunction

  function automatic vector_t random_vector();
    vector_t v;
    int      pick;
    int      kind;
    int      end_value;
    for (int i = 0; i < HEAD_BYTES; i++) v.head[i] = 8'($urandom());
    v.validator = validator_e'($urandom_range(0, VALIDATORS - 1));
    case ($urandom_range(0, 9))
      0: v.cursor = '0;
      1: v.cursor = PKT_CURSOR_W'(2 * WINDOW_BYTES);
      2: v.cursor = PKT_CURSOR_W'($urandom());
      default: v.cursor = PKT_CURSOR_W'($urandom_range(0, 2 * WINDOW_BYTES));
    endcase
    kind = $urandom_range(0, 9);
    v = with_layer(v, kind < 3 ? LAYER_ABSENT : (kind < 6 ? LAYER_USABLE : kind - 5),
                   $urandom_range(0, IP_END_MAX));
    if (kind == 9) v.ip = random_layer();
    v.whole = 1'($urandom());
    v.packet_end = PKT_CURSOR_W'($urandom());
    v.name = "random";

    // mostly well formed, so that later rules are reached
    if ($urandom_range(0, 9) != 0) begin
      case (v.validator)
        VALID_IPV4: begin
          v.head[0][7:4] = $urandom_range(0, 7) != 0 ? 4'd4 : 4'($urandom());
          case ($urandom_range(0, 5))
            0: v.head[0][3:0] = 4'd4;
            1: v.head[0][3:0] = 4'($urandom());
            2: v.head[0][3:0] = 4'd15;
            default: v.head[0][3:0] = 4'd5;
          endcase
          pick = pick_length(4 * int'(v.head[0][3:0]));
          v.head[2] = 8'(pick >> 8);
          v.head[3] = 8'(pick);
        end
        VALID_IPV6: begin
          v.head[0][7:4] = $urandom_range(0, 7) != 0 ? 4'd6 : 4'($urandom());
          pick = ($urandom_range(0, 5) == 0) ? 0 : pick_length($urandom_range(1, 500));
          v.head[4] = 8'(pick >> 8);
          v.head[5] = 8'(pick);
          if ($urandom_range(0, 2) != 0) v = address(v, 8, random_address(1'b0));
          if ($urandom_range(0, 2) != 0) v = address(v, 24, random_address(1'b1));
        end
        VALID_TCP: begin
          case ($urandom_range(0, 5))
            0: v.head[12][7:4] = 4'd4;
            1: v.head[12][7:4] = 4'($urandom());
            2: v.head[12][7:4] = 4'd15;
            default: v.head[12][7:4] = 4'd5;
          endcase
        end
        VALID_UDP: begin
          pick = pick_length(8);
          v.head[4] = 8'(pick >> 8);
          v.head[5] = 8'(pick);
        end
        VALID_GRE: begin
          if ($urandom_range(0, 3) != 0) v.head[1][2:0] = 3'd0;
          if ($urandom_range(0, 3) != 0) v.head[0][6] = 1'b0;
        end
        VALID_VXLAN: begin
          if ($urandom_range(0, 3) != 0) v.head[0] = 8'h08;
          if ($urandom_range(0, 3) != 0) begin
            v.head[1] = 8'h00;
            v.head[2] = 8'h00;
            v.head[3] = 8'h00;
            v.head[7] = 8'h00;
            if ($urandom_range(0, 2) == 0) begin
              pick = VXLAN_RESERVED[$urandom_range(0, 3)];
              v.head[pick][$urandom_range(0, 7)] = 1'b1;
            end
          end
        end
        VALID_GENEVE: if ($urandom_range(0, 2) != 0) v.head[0][7:6] = 2'd0;
        default: ;
      endcase
    end

    // ends next to the one the validator compares
    end_value = checked_end(v);
    if (end_value >= 0) begin
      pick = near(end_value);
      if (pick >= 0 && pick <= IP_END_MAX) v.ip.ip_end = IP_END_W'(pick);
      pick = near(end_value);
      if (pick >= 0 && pick <= PACKET_END_MAX) v.packet_end = PKT_CURSOR_W'(pick);
    end
    return v;
  endfunction

  // rules that hold for every input

  assert property (@(posedge clk) disable iff (!checking) fail == (rule != RULE_NONE))
  else begin
    if (assert_fails == 0) $display("cycle %0d: fail %0b with rule %0d", cycle, fail, rule);
    assert_fails++;
  end

  assert property (@(posedge clk) disable iff (!checking)
                   validator == VALID_NONE |-> !fail && !outer && ip_end == '0)
  else begin
    if (assert_fails == 0) $display("cycle %0d: output without a validator", cycle);
    assert_fails++;
  end

  assert property (@(posedge clk) disable iff (!checking)
                   outer |-> !ip.valid && !whole && validator inside {VALID_IPV4, VALID_IPV6})
  else begin
    if (assert_fails == 0) $display("cycle %0d: outer flag out of place", cycle);
    assert_fails++;
  end

  task automatic need(input int seen, input int least, input string what);
    if (seen < least) begin
      seen_short++;
      $display("too few: %s, %0d", what, seen);
    end
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20260104 + 32'(seed) - 1));
    checking = 1'b0;

    run_ipv4();
    run_ipv6();
    run_tcp();
    run_udp();
    run_gre();
    run_vxlan();
    run_geneve();
    run_none();
    for (int n = 0; n < RANDOM_VECTORS; n++) apply(random_vector());
    @(negedge clk);
    @(negedge clk);

    $display("checked %0d vectors, %0d of them directed", checks, directed_checks);
    for (int kind = 0; kind < VALIDATORS; kind++) begin
      string text;
      text = $sformatf("%s: pass %0d, fail by rule", name_of(kind), seen_pass[kind]);
      for (int r = 1; r <= rules_of(kind); r++) text = {text, $sformatf(" %0d", seen_fail[kind][r])};
      $display("%s", text);
      need(seen_pass[kind], MIN_SEEN, $sformatf("%s passing", name_of(kind)));
      for (int r = 1; r <= rules_of(kind); r++) begin
        need(seen_fail[kind][r], MIN_SEEN, $sformatf("%s failing rule %0d", name_of(kind), r));
      end
    end
    for (int kind = int'(VALID_IPV4); kind <= int'(VALID_UDP); kind++) begin
      $display("%s end: past enclosing %0d, at enclosing %0d, past packet %0d, at packet %0d, skipped %0d",
               name_of(kind), seen_end_enclosing[kind], seen_at_enclosing[kind],
               seen_end_whole[kind], seen_at_whole[kind], seen_end_skipped[kind]);
      need(seen_end_enclosing[kind], MIN_SEEN, $sformatf("%s past the enclosing end", name_of(kind)));
      need(seen_at_enclosing[kind], MIN_SEEN, $sformatf("%s at the enclosing end", name_of(kind)));
      need(seen_end_whole[kind], MIN_SEEN, $sformatf("%s past the packet end", name_of(kind)));
      need(seen_at_whole[kind], MIN_SEEN, $sformatf("%s at the packet end", name_of(kind)));
      need(seen_end_skipped[kind], MIN_SEEN, $sformatf("%s past an end not usable", name_of(kind)));
    end
    for (int kind = int'(VALID_IPV4); kind <= int'(VALID_IPV6); kind++) begin
      $display("%s outer: passing %0d, failing %0d", name_of(kind), seen_outer[kind][0],
               seen_outer[kind][1]);
      need(seen_outer[kind][0], MIN_SEEN, $sformatf("%s outer passing", name_of(kind)));
      need(seen_outer[kind][1], MIN_SEEN, $sformatf("%s outer failing", name_of(kind)));
    end
    $display("ipv6 payload length 0 past an end %0d, udp length 0 over ipv6 %0d", seen_jumbo,
             seen_udp_zero);
    need(seen_jumbo, MIN_SEEN, "ipv6 payload length 0 past an end");
    need(seen_udp_zero, MIN_SEEN, "udp length 0 over ipv6");

    if (errors == 0 && model_errors == 0 && assert_fails == 0 && seen_short == 0) begin
      $display("TEST unit_validate PASS");
      $finish;
    end else begin
      $display("TEST unit_validate FAIL %0d mismatches, %0d model errors, %0d assertion failures, %0d cases too few",
               errors, model_errors, assert_fails, seen_short);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0 || model_errors != 0 || assert_fails != 0)) begin
      $display("TEST unit_validate FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
