package rpe_tb_pkg;

  localparam int SEGMENTS = rpe_pkg::SEGMENTS;
  localparam int SEG_BYTES = 128;
  localparam int BEAT_BITS = 8 * SEG_BYTES * SEGMENTS;
  localparam int MD_BITS = 1024;
  localparam int STATUS_BITS = 384;
  localparam int LATENCY = rpe_pkg::LATENCY;
  localparam int HOLD_WAIT = 16;
`ifdef RPE_CONFIG_SMALL
  localparam int PASS_HEAD_CYCLES = 8;
  localparam int PASS_LANE_CYCLES = 18;
`else
  localparam int PASS_HEAD_CYCLES = 38;
  localparam int PASS_LANE_CYCLES = 48;
`endif
  localparam int PASS_WAIT = (2 * HOLD_WAIT + 1 > PASS_HEAD_CYCLES) ? 2 * HOLD_WAIT + 1 - PASS_HEAD_CYCLES : 0;
  localparam int LATENCY2 = PASS_HEAD_CYCLES + PASS_WAIT + 2 + PASS_LANE_CYCLES + 2;
  localparam int LATENCY_LIMIT = 56;
  localparam int COMMIT_DELAY = 4;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint CYCLE_CAP = 20000000;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_EPOCH = 12'h010;
  localparam logic [11:0] REG_COMMIT = 12'h014;
  localparam logic [11:0] REG_PASS_CTRL = 12'h018;
  localparam logic [11:0] REG_PASS_STATUS = 12'h01c;
  localparam logic [11:0] REG_TBL_CMD = 12'h020;
  localparam logic [11:0] REG_TBL_TAG = 12'h024;
  localparam logic [11:0] REG_RX_DROPPED = 12'h0a0;
  localparam logic [11:0] REG_RX_TRUNCATED = 12'h0a4;
  localparam logic [11:0] REG_STATS_CTRL = 12'h400;
  localparam logic [11:0] REG_STATS_PKT_IN = 12'h480;
  localparam logic [11:0] REG_STATS_PKT_OUT = 12'h488;
  localparam logic [11:0] REG_STATS_IP4_BAD = 12'h490;
  localparam logic [11:0] REG_STATS_L4_BAD = 12'h498;
  localparam logic [11:0] REG_STATS_L4_UNVERIFIED = 12'h4a0;
  localparam logic [11:0] REG_STATS_RESUMED = 12'h4a8;
  localparam logic [11:0] REG_STATS_IP_LENGTH_BAD = 12'h4b0;
  localparam logic [11:0] REG_STATS_EXC = 12'h500;
  localparam logic [11:0] REG_STATS_NODE = 12'h600;

  localparam int EXC_COUNTERS = 16;
  localparam int NODE_COUNTERS = 64;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // status word fields
  localparam int ST_EPOCH = 17;
  localparam int ST_TRUNC = 22;
  localparam int ST_FULL = 25;
  localparam int ST_WIN_LEN = 37;
  localparam int ST_RESUMED = 46;
  localparam int ST_VALIDATOR = 324;
  localparam int ST_RULE = 327;
  localparam int ST_HASH_VALID = 348;
  localparam int ST_HASH_PROF = 349;
  localparam int HASH_AREAS = 5;

  // l4 check results on m_axis_tl4, two bits per check
  localparam int L4_CHECKS = 2;
  localparam int L4_BAD = 2;
  localparam int L4_UNVERIFIED = 3;

  function automatic bit l4_any(int code, int result);
    for (int k = 0; k < L4_CHECKS; k++) if (((code >> (2 * k)) & 3) == result) return 1;
    return 0;
  endfunction

  // a truncated end leaves none and unverified as they are and makes every summed check unverified
  function automatic int l4_truncated(int code);
    int out = 0;
    for (int k = 0; k < L4_CHECKS; k++) begin
      int result = (code >> (2 * k)) & 3;
      out |= ((result == 0) ? 0 : L4_UNVERIFIED) << (2 * k);
    end
    return out;
  endfunction

  // outer ip length result on m_axis_tiplen, two bits per segment
  localparam int IPLEN_BAD = 2;
  localparam int IPLEN_UNVERIFIED = 3;

  // a pending check meets a truncated end
  function automatic int iplen_truncated(int code);
    return (code == 0) ? 0 : IPLEN_UNVERIFIED;
  endfunction

  class tb_random;
    bit [63:0] state;

    function new(longint unsigned seed);
      reseed(seed);
    endfunction

    function void reseed(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[47:16];
    endfunction

    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return next() % n;
    endfunction

    function bit percent(int pct);
      return below(100) < pct;
    endfunction
  endclass

  // exception and node visits of one walk
  class tb_walk;
    int exc;
    int nodes[$];
    bit ip4_bad;
    int l4;
    int iplen;
  endclass

  class tb_expect;
    int out_len;
    bit trunc;
    logic [MD_BITS-1:0] md;
    logic [STATUS_BITS-1:0] status;
    int l4;
    int iplen;
    // by cut length, 0 for the packet as sent
    tb_walk walk[int];
    // whole expectation of a packet cut past the window, by cut length
    tb_expect cut[int];
  endclass

  class tb_packet;
    int id;
    int port;
    bit err;
    int seg;
    int hold;
    int hold_beat = 1;
    int beats;
    bit open_end;
    bit stray;
    byte unsigned data[];
    tb_expect variant[2];

    // filled in by the driver
    int start_seg;
    longint start_cycle;
    longint window_cycle = -1;
    byte unsigned tail[];
    string label = "";

    function bit has_expect();
      return variant[0] != null || variant[1] != null;
    endfunction

    function tb_packet copy();
      tb_packet other = new();
      other.id = id;
      other.port = port;
      other.err = err;
      other.seg = seg;
      other.hold = hold;
      other.hold_beat = hold_beat;
      other.open_end = open_end;
      other.data = data;
      other.variant = variant;
      return other;
    endfunction
  endclass

  // random streams
  tb_random rng_rx = new(1);
  tb_random rng_tx = new(2);
  tb_random rng_axil = new(3);
  tb_random rng_test = new(4);

  function automatic void reseed_all(longint unsigned seed);
    rng_rx.reseed(seed * 4 + 1);
    rng_tx.reseed(seed * 4 + 2);
    rng_axil.reseed(seed * 4 + 3);
    rng_test.reseed(seed * 4 + 4);
  endfunction

  // knobs
  int idle_pct = 0;
  int bp_pct = 0;
  int bp_mode = 0;
  int rate_gbps = 0;
  int count_alias_pct = 0;

  // cycle count, advanced at every rising edge
  longint cycle = 0;
  longint last_progress = 0;

  // queues between the command thread, the driver and the monitor
  tb_packet rx_queue[$];
  tb_packet expected[$];
  int unsigned dropped_expected = 0;

  // commits in effect, by the cycle both write handshakes completed
  longint commit_cycles[$];

  // directed test controls
  bit force_tready_low = 0;
  bit tolerate_drops = 0;
  int skipped_packets = 0;
  int cut_packets = 0;
  bit commit_cov[6][2];
  bit cov_enable = 0;

  // statistics the counter block must hold, from the walks of the packets that left
  longint stat_pkt_in = 0;
  longint stat_pkt_out = 0;
  longint stat_ip4_bad = 0;
  longint stat_l4_bad = 0;
  longint stat_l4_unverified = 0;
  longint stat_resumed = 0;
  longint stat_ip_length_bad = 0;
  longint stat_exc[EXC_COUNTERS];
  longint stat_node[NODE_COUNTERS];

  function automatic void stats_clear();
    stat_pkt_in = 0;
    stat_pkt_out = 0;
    stat_ip4_bad = 0;
    stat_l4_bad = 0;
    stat_l4_unverified = 0;
    stat_resumed = 0;
    stat_ip_length_bad = 0;
    foreach (stat_exc[i]) stat_exc[i] = 0;
    foreach (stat_node[i]) stat_node[i] = 0;
  endfunction

  // packets that left while the log is on, for a clear under traffic
  class tb_stat_record;
    longint admit_cycle;
    longint out_cycle;
    longint end_cycle;
    int l4;
    int iplen;
    tb_walk walk;
  endclass

  bit stat_log_enable = 0;
  tb_stat_record stat_log[$];

  function automatic void stats_add(tb_walk walk, int l4, int iplen, bit resumed = 0);
    if (resumed) stat_resumed++;
    stat_exc[walk.exc]++;
    foreach (walk.nodes[i]) stat_node[walk.nodes[i]]++;
    if (walk.ip4_bad) stat_ip4_bad++;
    if (l4_any(l4, L4_BAD)) stat_l4_bad++;
    if (l4_any(l4, L4_UNVERIFIED)) stat_l4_unverified++;
    if (iplen == IPLEN_BAD) stat_ip_length_bad++;
  endfunction

  // results
  int errors = 0;
  int errors_shown = 20;
  string first_error = "";
  // by mode, 0 for the second pass off
  int latency_min[2] = '{0, 0};
  int latency_max[2] = '{0, 0};
  int latency_count[2] = '{0, 0};
  int packets_out = 0;
  int packets_in = 0;
  int truncated_out = 0;
  longint bytes_offered = 0;
  longint first_in_cycle = -1;
  longint last_in_cycle = -1;
  longint first_out_cycle = -1;
  longint last_out_cycle = -1;

  // latency from head window completion at the receive port, by stimulus label and start segment
  class tb_latency_row;
    string label;
    int count[SEGMENTS];
    int least[SEGMENTS];
    int most[SEGMENTS];

    function void add(int seg, int latency);
      if (count[seg] == 0 || latency < least[seg]) least[seg] = latency;
      if (count[seg] == 0 || latency > most[seg]) most[seg] = latency;
      count[seg]++;
    endfunction

    function string text();
      string line = "";
      for (int s = 0; s < SEGMENTS; s++) begin
        if (count[s] == 0) continue;
        line = {line, $sformatf(" seg%0d %0d", s, least[s])};
        if (most[s] != least[s]) line = {line, $sformatf("-%0d", most[s])};
      end
      return line;
    endfunction
  endclass

  bit port_latency_on = 0;
  tb_latency_row port_rows[$];
  int port_latency_min = 0;
  int port_latency_max = 0;
  int port_latency_count = 0;
  int port_latency_left_out = 0;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= errors_shown) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void note_progress();
    last_progress = cycle;
  endfunction

  function automatic int predict_epoch(longint admit_cycle);
    int epoch = 0;
    foreach (commit_cycles[i]) if (commit_cycles[i] + COMMIT_DELAY <= admit_cycle) epoch ^= 1;
    return epoch;
  endfunction

  // second pass mode writes in effect, by the cycle both write handshakes completed
  longint pass_cycles[$];
  bit pass_values[$];
  bit pass_used = 0;

  function automatic void pass_add(longint c, bit value);
    pass_cycles.push_back(c);
    pass_values.push_back(value);
    pass_used = 1;
  endfunction

  function automatic void pass_remove(longint c);
    foreach (pass_cycles[i]) begin
      if (pass_cycles[i] == c) begin
        pass_cycles.delete(i);
        pass_values.delete(i);
        return;
      end
    end
  endfunction

  // the block is empty when a write is accepted, so the admission cycle decides the mode
  function automatic bit predict_pass(longint admit_cycle);
    bit mode = 0;
    foreach (pass_cycles[i]) if (pass_cycles[i] <= admit_cycle) mode = pass_values[i];
    return mode;
  endfunction

  function automatic int mode_latency(bit mode);
    return mode ? LATENCY2 : LATENCY;
  endfunction

  function automatic void commit_add(longint c);
    commit_cycles.push_back(c);
  endfunction

  function automatic void commit_remove(longint c);
    foreach (commit_cycles[i]) begin
      if (commit_cycles[i] == c) begin
        commit_cycles.delete(i);
        return;
      end
    end
  endfunction

  // parsing helpers
  function automatic void split(string line, ref string fields[$]);
    int start = -1;
    fields.delete();
    for (int i = 0; i <= line.len(); i++) begin
      byte c = (i < line.len()) ? line[i] : 8'h20;
      bit blank = (c == 8'h20) || (c == 8'h09) || (c == 8'h0a) || (c == 8'h0d);
      if (blank) begin
        if (start >= 0) fields.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  function automatic bit is_hex(string text);
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) if (hex_digit(text[i]) < 0) return 0;
    return 1;
  endfunction

  function automatic bit is_decimal(string text);
    if (text.len() == 0) return 0;
    for (int i = 0; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return 0;
    return 1;
  endfunction

  // byte 0 first, as in the stimulus file
  function automatic bit hex_bytes(string text, ref byte unsigned bytes[]);
    if (text.len() % 2 != 0 || !is_hex(text)) return 0;
    bytes = new[text.len() / 2];
    for (int i = 0; i < bytes.size(); i++)
      bytes[i] = byte'(hex_digit(text[2*i]) * 16 + hex_digit(text[2*i+1]));
    return 1;
  endfunction

  function automatic bit hex_vector(string text, int bits, ref logic [MD_BITS-1:0] value);
    byte unsigned bytes[];
    value = '0;
    if (text.len() != bits / 4) return 0;
    if (!hex_bytes(text, bytes)) return 0;
    foreach (bytes[i]) value[8*i+:8] = bytes[i];
    return 1;
  endfunction

endpackage
