module tb_toeplitz;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  localparam int KEY_BITS = HASH_KEY_BYTES * 8;
  localparam int FIELD_W = $bits(hash_field_t);
  localparam int RANDOM_PACKETS = 8000;
  localparam int RESET_PACKETS = 6000;
  localparam int PLACEMENTS = 40;
  localparam int WATCHDOG = 400000;
  localparam int MIN_SEEN = 40;
  localparam int SHOW_CASES = 12;

  // key of the receive-side scaling verification vectors
  localparam logic [KEY_BITS-1:0] RSS_KEY = {
    128'h6d5a56da_255b0ec2_4167253d_43a38fb0,
    128'hd0ca2bcb_ae7b30b4_77cb2da3_8030f20c,
    64'h6a42b73b_beac01fa
  };

  logic                 clk;
  logic                 rst_n;
  logic                 advance;
  logic                 prof_valid;
  hash_prof_t           prof;
  logic [  DEPTH_W-1:0] depth;
  logic [     MD_W-1:0] md;
  logic                 hash_valid;
  logic [   HASH_W-1:0] hash;

  rpe_toeplitz u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .prof_valid(prof_valid),
      .prof      (prof),
      .depth     (depth),
      .md        (md),
      .hash_valid(hash_valid),
      .hash      (hash)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef logic [7:0] byte_q[$];
  typedef int int_q[$];

  typedef struct {
    logic               valid;
    hash_prof_t         prof;
    logic [DEPTH_W-1:0] depth;
    logic [MD_W-1:0]    md;
    logic [HASH_W-1:0]  want;
    string              name;
  } packet_t;

  // reference model, written from the rules of the specification

  function automatic int area_base(input hash_field_t field, input int frame_depth);
    case (field.area)
      AREA_BASE: return 0;
      AREA_CURRENT: return MD_AREA_BYTES * (frame_depth + 1);
      default: return MD_AREA_BYTES * int'(field.area);
    endcase
  endfunction

  // block byte of every input byte, field 0 first
  function automatic int_q input_positions(input hash_prof_t p, input int frame_depth);
    int_q positions;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      int first;
      if (!p.field[f].enable) continue;
      first = area_base(p.field[f], frame_depth) + int'(p.field[f].offset);
      for (int b = 0; b <= int'(p.field[f].len_m1); b++) positions.push_back(first + b);
    end
    return positions;
  endfunction

  function automatic byte_q input_bytes(input packet_t p);
    int_q  positions;
    byte_q bytes;
    positions = input_positions(p.prof, int'(p.depth));
    foreach (positions[n]) bytes.push_back(p.md[8*positions[n]+:8]);
    return bytes;
  endfunction

  function automatic logic key_bit(input logic [KEY_BITS-1:0] key, input int j);
    logic [7:0] key_byte;
    key_byte = key[KEY_BITS-1-8*(j/8)-:8];
    return key_byte[7-j%8];
  endfunction

  // every set input bit i adds key bits i to i + 31, key bit i going to hash bit 31
  function automatic logic [HASH_W-1:0] toeplitz(input logic [KEY_BITS-1:0] key,
                                                 input byte_q bytes);
    logic [HASH_W-1:0] result;
    result = '0;
    for (int i = 0; i < 8 * bytes.size(); i++) begin
      if (bytes[i/8][7-i%8]) begin
        for (int k = 0; k < HASH_W; k++) result[HASH_W-1-k] ^= key_bit(key, i + k);
      end
    end
    return result;
  endfunction

  // stimulus

  function automatic logic [KEY_BITS-1:0] random_key();
    logic [KEY_BITS-1:0] key;
    for (int w = 0; w < KEY_BITS / 32; w++) key[32*w+:32] = $urandom();
    case ($urandom_range(0, 31))
      0: key = '0;
      1: key = '1;
      default: ;
    endcase
    return key;
  endfunction

  function automatic logic [MD_W-1:0] random_block();
    logic [MD_W-1:0] block;
    for (int w = 0; w < MD_W / 32; w++) block[32*w+:32] = $urandom();
    case ($urandom_range(0, 31))
      0: block = '0;
      1: block = '1;
      default: ;
    endcase
    return block;
  endfunction

  // a field that is not enabled keeps random contents, since the limits do not apply to it
  function automatic hash_field_t unused_field();
    hash_field_t field;
    field = FIELD_W'($urandom());
    field.enable = 1'b0;
    return field;
  endfunction

  // lengths of 1 to 16 bytes over count fields, adding up to total
  function automatic int_q split(input int total, input int count);
    int_q lengths;
    int   left;
    do begin
      lengths.delete();
      left = total;
      for (int n = 0; n < count - 1; n++) begin
        int most;
        most = left - (count - 1 - n);
        if (most > HASH_FIELD_BYTES) most = HASH_FIELD_BYTES;
        lengths.push_back($urandom_range(1, most));
        left -= lengths[n];
      end
      lengths.push_back(left);
    end while (left > HASH_FIELD_BYTES);
    return lengths;
  endfunction

  // the enabled fields of a profile, in ascending field order
  function automatic logic [HASH_FIELDS-1:0] field_mask(input int count);
    logic [HASH_FIELDS-1:0] mask;
    do mask = HASH_FIELDS'($urandom()); while ($countones(mask) != count);
    return mask;
  endfunction

  function automatic int field_count(input int total);
    int fewest;
    int most;
    fewest = (total + HASH_FIELD_BYTES - 1) / HASH_FIELD_BYTES;
    most = (total < HASH_FIELDS) ? total : HASH_FIELDS;
    return $urandom_range(fewest, most);
  endfunction

  function automatic packet_t idle_packet();
    packet_t p;
    p.valid = 1'b0;
    p.prof.key = random_key();
    for (int f = 0; f < HASH_FIELDS; f++) p.prof.field[f] = FIELD_W'($urandom());
    p.depth = DEPTH_W'($urandom());
    p.md = random_block();
    p.want = '0;
    p.name = "idle";
    return p;
  endfunction

  // a random profile whose enabled fields add up to total bytes, anywhere in their areas
  function automatic packet_t random_packet(input int total);
    packet_t                p;
    int_q                   lengths;
    logic [HASH_FIELDS-1:0] mask;
    int                     n;
    p.valid = 1'b1;
    p.prof.key = random_key();
    p.depth = DEPTH_W'($urandom_range(0, MAX_DEPTH));
    p.md = random_block();
    p.name = "random";
    for (int f = 0; f < HASH_FIELDS; f++) p.prof.field[f] = unused_field();
    if (total > 0) begin
      lengths = split(total, field_count(total));
      mask = field_mask(lengths.size());
      n = 0;
      for (int f = 0; f < HASH_FIELDS; f++) begin
        int length;
        if (!mask[f]) continue;
        length = lengths[n++];
        p.prof.field[f].enable = 1'b1;
        p.prof.field[f].area = hash_area_e'($urandom_range(0, 4));
        p.prof.field[f].offset = MD_OFF_W'($urandom_range(0, MD_AREA_BYTES - length));
        p.prof.field[f].len_m1 = MD_LEN_W'(length - 1);
      end
    end
    p.want = toeplitz(p.prof.key, input_bytes(p));
    return p;
  endfunction

  // given input bytes laid into a random block through fields that do not overlap
  function automatic packet_t placed_packet(input logic [KEY_BITS-1:0] key, input byte_q bytes,
                                            input string name);
    packet_t                p;
    int_q                   lengths;
    logic [HASH_FIELDS-1:0] mask;
    logic [   MD_BYTES-1:0] used;
    int                     n;
    int                     next;
    p.valid = 1'b1;
    p.prof.key = key;
    p.depth = DEPTH_W'($urandom_range(0, MAX_DEPTH));
    p.md = random_block();
    p.want = toeplitz(key, bytes);
    p.name = name;
    for (int f = 0; f < HASH_FIELDS; f++) p.prof.field[f] = unused_field();
    lengths = split(bytes.size(), field_count(bytes.size()));
    mask = field_mask(lengths.size());
    used = '0;
    n = 0;
    next = 0;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      int length;
      int first;
      logic clash;
      if (!mask[f]) continue;
      length = lengths[n++];
      p.prof.field[f].enable = 1'b1;
      p.prof.field[f].len_m1 = MD_LEN_W'(length - 1);
      do begin
        p.prof.field[f].area = hash_area_e'($urandom_range(0, 4));
        p.prof.field[f].offset = MD_OFF_W'($urandom_range(0, MD_AREA_BYTES - length));
        first = area_base(p.prof.field[f], int'(p.depth)) + int'(p.prof.field[f].offset);
        clash = 1'b0;
        for (int b = 0; b < length; b++) clash |= used[first+b];
      end while (clash);
      for (int b = 0; b < length; b++) begin
        used[first+b] = 1'b1;
        p.md[8*(first+b)+:8] = bytes[next++];
      end
    end
    return p;
  endfunction

  // scoreboard

  packet_t pending;
  packet_t taken;
  packet_t shown;
  logic    shown_fresh;
  packet_t source[$];
  int      idle_percent;
  int      stall_percent;
  logic    garbage;
  int      stall_left;
  logic    checking;

  int      cycle;
  int      errors;
  int      model_errors;
  int      checks;
  int      checked;
  int      sent;
  int      dropped;
  int      vector_checks;
  int      seen_area[5];
  int      seen_current[MAX_DEPTH+1];
  int      seen_empty;
  int      seen_full;
  int      seen_long;
  int      seen_area_end;
  int      seen_idle;
  int      seen_held;
  int      seen_garbage;
  int      seen_resets;
  int      seen_short;

  function automatic string hex_of(input byte_q bytes);
    string text;
    text = "";
    foreach (bytes[n]) text = {text, $sformatf("%02h", bytes[n])};
    return text;
  endfunction

  function automatic string describe(input packet_t p);
    string text;
    text = $sformatf("%s, depth %0d, key %h,", p.name, p.depth, p.prof.key);
    for (int f = 0; f < HASH_FIELDS; f++) begin
      if (p.prof.field[f].enable) begin
        text = {
          text,
          $sformatf(
              " field %0d area %0d offset %0d length %0d,",
              f,
              p.prof.field[f].area,
              p.prof.field[f].offset,
              int'(p.prof.field[f].len_m1) + 1
          )
        };
      end
    end
    return {text, " input ", hex_of(input_bytes(p))};
  endfunction

  task automatic count_packet(input packet_t p);
    int total;
    total = 0;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      hash_field_t field;
      field = p.prof.field[f];
      if (!field.enable) continue;
      total += int'(field.len_m1) + 1;
      seen_area[int'(field.area)]++;
      if (field.area == AREA_CURRENT) seen_current[int'(p.depth)]++;
      if (field.len_m1 == MD_LEN_W'(HASH_FIELD_BYTES - 1)) seen_long++;
      if (int'(field.offset) + int'(field.len_m1) + 1 == MD_AREA_BYTES) seen_area_end++;
    end
    if (total == 0) seen_empty++;
    if (total == HASH_INPUT_BYTES) seen_full++;
  endtask

  task automatic add(input packet_t p);
    count_packet(p);
    source.push_back(p);
  endtask

  function automatic packet_t next_packet();
    if (source.size() == 0 || $urandom_range(0, 99) < idle_percent) return idle_packet();
    return source.pop_front();
  endfunction

  task automatic check_output();
    logic [HASH_W-1:0] want_hash;
    if (!checking) return;
    want_hash = shown.valid ? shown.want : '0;
    checks++;
    if (hash_valid !== shown.valid || hash !== want_hash) begin
      errors++;
      if (errors <= SHOW_CASES) begin
        $display("cycle %0d%s: %s: expected valid %0b hash %h, seen valid %0b hash %h", cycle,
                 shown_fresh ? "" : " (frozen)", shown.valid ? describe(shown) : "no packet",
                 shown.valid, want_hash, hash_valid, hash);
      end
    end else if (shown_fresh && shown.valid) begin
      checked++;
    end
    shown_fresh = 1'b0;
  endtask

  task automatic drive_garbage();
    packet_t junk;
    junk = idle_packet();
    prof_valid = 1'($urandom());
    prof = junk.prof;
    depth = junk.depth;
    md = junk.md;
  endtask

  // one clock: check the output, then drive the inputs of the next edge and follow it
  task automatic step(input logic in_reset);
    logic go;
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST toeplitz FAIL watchdog");
      $fatal(1);
    end
    check_output();

    rst_n = !in_reset;
    if (in_reset) begin
      drive_garbage();
      advance = 1'b1;
      if (taken.valid) dropped++;
      taken = idle_packet();
      shown = idle_packet();
      return;
    end

    // stalls come alone or in bursts
    if (stall_left == 0 && $urandom_range(0, 99) < stall_percent) begin
      stall_left = ($urandom_range(0, 7) == 0) ? $urandom_range(2, 20) : 1;
    end
    go = (stall_left == 0);
    if (!go) stall_left--;

    if (go || !garbage) begin
      prof_valid = pending.valid;
      prof = pending.prof;
      depth = pending.depth;
      md = taken.md;
    end else begin
      drive_garbage();
    end
    advance = go;
    if (!go) begin
      if (garbage) seen_garbage++;
      else seen_held++;
      return;
    end

    shown = taken;
    shown_fresh = 1'b1;
    taken = pending;
    if (taken.valid) sent++;
    else if (checking) seen_idle++;
    pending = next_packet();
  endtask

  task automatic run(input int idle, input int stall, input logic junk);
    idle_percent = idle;
    stall_percent = stall;
    garbage = junk;
    while (source.size() > 0) step(1'b0);
  endtask

  task automatic flush();
    stall_percent = 0;
    stall_left = 0;
    for (int n = 0; n < 4; n++) step(1'b0);
  endtask

  // published examples

  typedef struct {
    string             name;
    logic [127:0]      source;
    logic [127:0]      destination;
    int                address_bytes;
    int                source_port;
    int                destination_port;
    logic [HASH_W-1:0] addresses_hash;
    logic [HASH_W-1:0] ports_hash;
  } example_t;

  function automatic example_t example(input string name, input logic [127:0] source,
                                       input logic [127:0] destination, input int address_bytes,
                                       input int source_port, input int destination_port,
                                       input logic [HASH_W-1:0] addresses_hash,
                                       input logic [HASH_W-1:0] ports_hash);
    example_t e;
    e.name = name;
    e.source = source;
    e.destination = destination;
    e.address_bytes = address_bytes;
    e.source_port = source_port;
    e.destination_port = destination_port;
    e.addresses_hash = addresses_hash;
    e.ports_hash = ports_hash;
    return e;
  endfunction

  // source address, destination address, then source and destination port, in network order
  function automatic byte_q example_bytes(input example_t e, input logic ports);
    byte_q bytes;
    for (int b = e.address_bytes - 1; b >= 0; b--) bytes.push_back(e.source[8*b+:8]);
    for (int b = e.address_bytes - 1; b >= 0; b--) bytes.push_back(e.destination[8*b+:8]);
    if (ports) begin
      bytes.push_back(8'(e.source_port >> 8));
      bytes.push_back(8'(e.source_port));
      bytes.push_back(8'(e.destination_port >> 8));
      bytes.push_back(8'(e.destination_port));
    end
    return bytes;
  endfunction

  // Microsoft, "Verifying the RSS Hash Calculation", the IPv4 and IPv6 tables (the IPv4 only,
  // IPv4 with TCP, IPv6 only and IPv6 with TCP columns)
  example_t examples[8];

  task automatic load_examples();
    examples[0] = example("66.9.149.187:2794 to 161.142.100.80:1766", 128'h420995bb,
                          128'ha18e6450, 4, 2794, 1766, 32'h323e8fc2, 32'h51ccc178);
    examples[1] = example("199.92.111.2:14230 to 65.69.140.83:4739", 128'hc75c6f02,
                          128'h41458c53, 4, 14230, 4739, 32'hd718262a, 32'hc626b0ea);
    examples[2] = example("24.19.198.95:12898 to 12.22.207.184:38024", 128'h1813c65f,
                          128'h0c16cfb8, 4, 12898, 38024, 32'hd2d0a5de, 32'h5c2b394a);
    examples[3] = example("38.27.205.30:48228 to 209.142.163.6:2217", 128'h261bcd1e,
                          128'hd18ea306, 4, 48228, 2217, 32'h82989176, 32'hafc7327f);
    examples[4] = example("153.39.163.191:44251 to 202.188.127.2:1303", 128'h9927a3bf,
                          128'hcabc7f02, 4, 44251, 1303, 32'h5d1809c5, 32'h10e828a2);
    examples[5] = example("[3ffe:2501:200:1fff::7]:2794 to [3ffe:2501:200:3::1]:1766",
                          128'h3ffe2501_02001fff_00000000_00000007,
                          128'h3ffe2501_02000003_00000000_00000001, 16, 2794, 1766,
                          32'h2cc18cd5, 32'h40207d3d);
    examples[6] = example("[3ffe:501:8::260:97ff:fe40:efab]:14230 to [ff02::1]:4739",
                          128'h3ffe0501_00080000_026097ff_fe40efab,
                          128'hff020000_00000000_00000000_00000001, 16, 14230, 4739,
                          32'h0f0c461c, 32'hdde51bbf);
    examples[7] = example(
        "[3ffe:1900:4545:3:200:f8ff:fe21:67cf]:44251 to [fe80::200:f8ff:fe21:67cf]:38024",
        128'h3ffe1900_45450003_0200f8ff_fe2167cf, 128'hfe800000_00000000_0200f8ff_fe2167cf, 16,
        44251, 38024, 32'h4b61e985, 32'h02d1feef);
  endtask

  task automatic check_model(input byte_q bytes, input logic [HASH_W-1:0] want,
                             input string name);
    logic [HASH_W-1:0] seen;
    seen = toeplitz(RSS_KEY, bytes);
    if (seen !== want) begin
      model_errors++;
      $display("model: %s gives %h, published %h", name, seen, want);
    end
  endtask

  // the published value is expected, not the model's
  function automatic packet_t example_packet(input byte_q bytes, input logic [HASH_W-1:0] want,
                                             input string name);
    packet_t p;
    p = placed_packet(RSS_KEY, bytes, name);
    p.want = want;
    return p;
  endfunction

  task automatic run_examples();
    foreach (examples[e]) begin
      for (int ports = 0; ports < 2; ports++) begin
        byte_q             bytes;
        logic [HASH_W-1:0] want;
        string             name;
        bytes = example_bytes(examples[e], ports[0]);
        want = ports[0] ? examples[e].ports_hash : examples[e].addresses_hash;
        name = {examples[e].name, ports[0] ? "" : ", addresses only"};
        check_model(bytes, want, name);

        // the first placement alone, then back to back
        add(example_packet(bytes, want, name));
        run(0, 0, 1'b0);
        flush();
        for (int n = 1; n < PLACEMENTS; n++) add(example_packet(bytes, want, name));
        vector_checks += PLACEMENTS;
      end
    end
    run(0, 0, 1'b0);
    flush();
  endtask

  // one set input bit at every position of a 36-byte input, the other input bytes zero
  task automatic run_walking_one();
    for (int i = 0; i < 8 * HASH_INPUT_BYTES; i++) begin
      byte_q bytes;
      for (int b = 0; b < HASH_INPUT_BYTES; b++) bytes.push_back(8'h00);
      bytes[i/8][7-i%8] = 1'b1;
      add(placed_packet(random_key(), bytes, $sformatf("input bit %0d alone", i)));
    end
    run(0, 0, 1'b0);
    flush();
  endtask

  function automatic int random_total();
    case ($urandom_range(0, 15))
      0: return 0;
      1, 2, 3: return HASH_INPUT_BYTES;
      default: return $urandom_range(1, HASH_INPUT_BYTES);
    endcase
  endfunction

  task automatic add_random(input int count);
    for (int n = 0; n < count; n++) add(random_packet(random_total()));
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd8675309 + 32'(seed) - 1));

    load_examples();
    pending = idle_packet();
    taken = idle_packet();
    shown = idle_packet();
    shown_fresh = 1'b0;
    checking = 1'b0;
    stall_left = 0;
    idle_percent = 0;
    stall_percent = 0;
    garbage = 1'b0;
    rst_n = 1'b0;
    advance = 1'b1;
    drive_garbage();

    // reset, then outputs clear from the first cycle after it
    step(1'b1);
    checking = 1'b1;
    step(1'b1);
    step(1'b1);
    flush();

    run_examples();
    run_walking_one();

    // back to back
    add_random(RANDOM_PACKETS);
    run(0, 0, 1'b0);

    // idle cycles and stalls with the inputs held, as the pipeline holds them
    add_random(RANDOM_PACKETS);
    run(25, 30, 1'b0);

    // idle cycles and stalls with random inputs while frozen
    add_random(RANDOM_PACKETS);
    run(25, 30, 1'b1);
    flush();

    // resets of one to three cycles in mid-stream
    add_random(RESET_PACKETS);
    idle_percent = 20;
    stall_percent = 20;
    while (source.size() > 0) begin
      if ($urandom_range(0, 199) == 0) begin
        int length;
        length = $urandom_range(1, 3);
        for (int n = 0; n < length; n++) step(1'b1);
        seen_resets++;
        garbage = ~garbage;
      end else begin
        step(1'b0);
      end
    end
    flush();

    $display("checked %0d packets in %0d output checks, %0d of them published examples",
             checked, checks, vector_checks);
    $display("sent %0d packets, %0d dropped by %0d resets, %0d idle cycles", sent, dropped,
             seen_resets, seen_idle);
    $display("stall cycles: %0d held, %0d with random inputs", seen_held, seen_garbage);
    $display("fields by area: %0d %0d %0d %0d %0d, current frame at depth 0 to 2: %0d %0d %0d",
             seen_area[0], seen_area[1], seen_area[2], seen_area[3], seen_area[4],
             seen_current[0], seen_current[1], seen_current[2]);
    $display("no field %0d, 36 bytes %0d, 16-byte fields %0d, fields at an area end %0d",
             seen_empty, seen_full, seen_long, seen_area_end);

    foreach (seen_area[a]) if (seen_area[a] < MIN_SEEN) seen_short++;
    foreach (seen_current[d]) if (seen_current[d] < MIN_SEEN) seen_short++;
    if (seen_short > 0 ||
        seen_empty < MIN_SEEN || seen_full < MIN_SEEN || seen_long < MIN_SEEN ||
        seen_area_end < MIN_SEEN || seen_idle < MIN_SEEN || seen_held < MIN_SEEN ||
        seen_garbage < MIN_SEEN || seen_resets < 10 || dropped < 5) begin
      errors++;
      $display("too few of some case");
    end
    if (checked != sent - dropped) begin
      errors++;
      $display("%0d packets sent and not dropped, %0d checked", sent - dropped, checked);
    end

    if (errors == 0 && model_errors == 0) begin
      $display("TEST toeplitz PASS");
      $finish;
    end else begin
      $display("TEST toeplitz FAIL %0d mismatches, %0d model errors, %0d packets checked",
               errors, model_errors, checked);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0 || model_errors != 0)) begin
      $display("TEST toeplitz FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
