module tb_md_assemble;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  localparam int PIPE_LATENCY = LAT_TLV + LAT_ASSEMBLE + LAT_HASH;
  localparam int RANDOM_PACKETS = 3000;
  localparam int WATCHDOG = 60000;

  typedef tlv_result_t [TLV_ENGINES-1:0] answer_t;

  logic                           clk;
  logic                           rst_n;
  logic                           advance;

  slot_t                          stim;
  region_t      [TLV_ENGINES-1:0] engine_region;
  answer_t                        engine_result;
  lane_out_t                      out;
  walk_report_t                   report;

  // device under test, the lane after its last stage, with the engines played by the testbench
  rpe_lane_tail u_tail (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .slot         (stim),
      .engine_region(engine_region),
      .engine_result(engine_result),
      .hash_prof    ('0),
      .partial      ('0),
      .out          (out),
      .report       (report)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference model, written from the metadata, status and tlv rules
  typedef struct {
    logic                          valid;
    logic [7:0]                    md[MD_BYTES];
    logic [STATUS_W-1:0]           status;
    logic                          ip_pending;
    logic [IP_END_W-1:0]           ip_end;
    logic [STAGES-1:0]             node_valid;
    logic [STAGES-1:0][NODE_W-1:0] node_trail;
    par_report_t                   par;
    int                            id;
  } expect_t;

  typedef struct {
    logic    present[TLV_ENGINES];
    int      stage[TLV_ENGINES];
    region_t region[TLV_ENGINES];
  } pick_t;

  function automatic logic [7:0] window_byte(input slot_t s, input int offset);
    if (offset >= WINDOW_BYTES) return 8'h00;
    return s.window[8*offset+:8];
  endfunction

  // the first two regions in walk order go to the engines
  function automatic pick_t pick_regions(input slot_t s);
    pick_t p;
    int n;
    n = 0;
    for (int e = 0; e < TLV_ENGINES; e++) begin
      p.present[e] = 1'b0;
      p.stage[e]   = -1;
      p.region[e]  = '0;
    end
    if (!s.valid) return p;
    for (int k = 0; k < STAGES; k++) begin
      if (s.regions[k].valid && n < TLV_ENGINES) begin
        p.present[n] = 1'b1;
        p.stage[n]   = k;
        p.region[n]  = s.regions[k];
        n++;
      end
    end
    return p;
  endfunction

  function automatic logic parse_request(input pick_t p, input int e);
    return p.present[e] && (int'(p.region[e].length) <= TLV_REGION_BYTES);
  endfunction

  // the outer ip length check counts when its node lies at or before the final stop point
  function automatic logic outer_counts(input slot_t s, input int fail, input int stop);
    return s.csum.outer.valid && (fail < 0 || int'(s.csum.outer.stage) <= stop);
  endfunction

  function automatic void write_record(inout logic [7:0] md[MD_BYTES], input slot_t s,
                                       input record_t rec);
    int base;
    if (!rec.valid) return;
    base = rec.frame ? 32 * (1 + int'(rec.depth)) : 0;
    for (int b = 0; b <= int'(rec.len_m1); b++) begin
      int position;
      logic [7:0] value;
      position = int'(rec.md_off) + b;
      if (position >= 32 || base + position >= MD_BYTES) continue;
      if (rec.immediate) value = (b == 0) ? rec.source[7:0] : (b == 1) ? rec.source[15:8] : 8'h00;
      else value = window_byte(s, int'(rec.source) + b);
      md[base+position] = value;
    end
  endfunction

  function automatic expect_t model(input slot_t s, input answer_t a, input int id);
    expect_t e;
    pick_t p;
    int fail;
    int stop;
    logic parsed_at[STAGES];
    e.valid = s.valid;
    e.id = id;
    e.status = '0;
    e.ip_pending = 1'b0;
    e.ip_end = '0;
    e.node_valid = '0;
    e.node_trail = '0;
    e.par = '0;
    for (int i = 0; i < MD_BYTES; i++) e.md[i] = 8'h00;
    if (!s.valid) return e;

    // engine 0 fails first, a failure in engine 1 counts only without one in engine 0
    p = pick_regions(s);
    fail = -1;
    stop = STAGES - 1;
    for (int k = 0; k < STAGES; k++) parsed_at[k] = 1'b0;
    for (int n = 0; n < TLV_ENGINES; n++) begin
      if (!a[n].valid) continue;
      parsed_at[p.stage[n]] = 1'b1;
      if (fail < 0 && a[n].exc != EXC_NONE) begin
        fail = n;
        stop = p.stage[n];
      end
    end

    // node k's records, then its region's records in region order
    if (s.exc != EXC_NO_ROOT) begin
      for (int k = 0; k <= stop; k++) begin
        for (int r = 0; r < RULES; r++) write_record(e.md, s, s.records[k][r]);
        for (int n = 0; n < TLV_ENGINES; n++) begin
          if (!a[n].valid || p.stage[n] != k) continue;
          if (fail >= 0 && n > fail) continue;
          for (int r = 0; r < TLV_RECORDS; r++) write_record(e.md, s, a[n].records[r]);
        end
      end
    end

    e.status[4:0] = s.exc;
    e.status[17]  = s.epoch;
    if (s.exc == EXC_CONDITION) e.status[21:18] = s.cond_code;
    if (s.exc == EXC_VALIDATION) begin
      e.status[326:324] = s.validator;
      e.status[330:327] = s.validation_rule;
    end
    e.status[22] = s.trunc;
    e.status[23] = s.mac_err;
    e.status[24] = s.gap;
    e.status[25] = s.full;
    e.status[26] = s.parity_err;
    e.status[45:37] = s.win_len;
    if (s.exc != EXC_NO_ROOT) begin
      e.status[10:5]  = s.stop_node;
      e.status[14:11] = s.hdr_count;
      e.status[16:15] = s.depth;
      e.status[36:28] = s.stop_cursor;
      for (int k = 0; k <= stop; k++) begin
        if (s.regions[k].valid && !parsed_at[k]) begin
          e.status[64+k] = 1'b1;
          e.status[80+20*k+:8] = s.regions[k].offset;
          e.status[80+20*k+8+:9] = s.regions[k].length;
        end
      end
    end
    if (fail >= 0) begin
      e.status[4:0] = a[fail].exc;
      e.status[10:5] = p.region[fail].node_id;
      e.status[14:11] = 4'(stop + 1);
      e.status[16:15] = p.region[fail].depth;
      e.status[21:18] = '0;
      e.status[330:324] = '0;
      e.status[36:28] = p.region[fail].cursor;
    end
    e.status[27] = |e.status[75:64];
    e.ip_pending = outer_counts(s, fail, stop);
    e.ip_end = s.csum.outer.ip_end;

    // a handed-over walk shows its stage and cursor unless a region below the stage failed
    if (s.resumed && !(fail >= 0 && stop < int'(s.resume_stage))) begin
      e.status[46] = 1'b1;
      e.status[50:47] = s.resume_stage;
      e.status[59:51] = s.cursor;
    end

    for (int k = 0; k <= stop; k++) begin
      e.node_valid[k] = s.node_valid[k];
      e.node_trail[k] = s.node_trail[k];
    end
    e.par = s.par;
    return e;
  endfunction

  // stimulus helpers
  function automatic record_t make_record(input logic frame, input int depth, input int md_off,
                                          input int len, input logic immediate,
                                          input logic [MD_IMM_W-1:0] source);
    record_t rec;
    rec.valid = 1'b1;
    rec.frame = frame;
    rec.depth = DEPTH_W'(depth);
    rec.md_off = MD_OFF_W'(md_off);
    rec.len_m1 = MD_LEN_W'(len - 1);
    rec.immediate = immediate;
    rec.source = MD_IMM_W'(source);
    return rec;
  endfunction

  function automatic slot_t base_slot();
    slot_t s;
    s = '0;
    s.valid = 1'b1;
    for (int i = 0; i < WINDOW_BYTES; i++) s.window[8*i+:8] = 8'(i ^ 8'h5a);
    s.win_len = 9'd256;
    s.exc = EXC_NONE;
    s.stop_node = 6'd9;
    s.stop_cursor = 9'd54;
    s.hdr_count = 4'd3;
    return s;
  endfunction

  function automatic slot_t random_slot();
    slot_t s;
    int stop;
    int depth;
    s = '0;
    s.valid = ($urandom_range(0, 9) != 0);
    for (int i = 0; i < WINDOW_W / 32; i++) s.window[32*i+:32] = $urandom();
    s.win_len = WIN_LEN_W'($urandom_range(0, 256));
    s.whole = 1'($urandom());
    s.full = 1'($urandom());
    s.trunc = 1'($urandom());
    s.gap = 1'($urandom());
    s.mac_err = 1'($urandom());
    s.epoch = 1'($urandom());
    s.parity_err = 1'($urandom());
    s.cond_code = 4'($urandom());
    s.validator = validator_e'($urandom());
    s.validation_rule = RULE_W'($urandom());
    s.stop_node = NODE_W'($urandom());
    s.stop_cursor = CURSOR_W'($urandom());
    s.hdr_count = HDR_COUNT_W'($urandom_range(0, 12));
    s.depth = DEPTH_W'($urandom_range(0, 2));
    s.exc = exc_e'($urandom_range(0, 13));
    stop = (s.exc == EXC_NO_ROOT) ? 0 : $urandom_range(0, STAGES);
    depth = 0;
    for (int k = 0; k < STAGES; k++) begin
      if ($urandom_range(0, 3) == 0 && depth < 2) depth++;
      for (int r = 0; r < RULES; r++) begin
        record_t rec;
        int source;
        case ($urandom_range(
            0, 3
        ))
          0: source = $urandom_range(0, 255);
          1: source = $urandom_range(230, 280);
          2: source = $urandom_range(0, 65535);
          default: source = $urandom_range(0, 64);
        endcase
        rec = make_record(
            1'($urandom()),
            ($urandom_range(
                0, 49
            ) == 0) ? 3 : depth,
            $urandom_range(
                0, 31
            ),
            $urandom_range(
                1, 16
            ),
            1'($urandom()),
            MD_IMM_W'(source)
        );
        // records past the stop point keep their fields but are not valid
        rec.valid = (k < stop) && ($urandom_range(0, 3) != 0);
        s.records[k][r] = rec;
      end
      s.regions[k] = region_t'({$urandom(), $urandom()});
      s.regions[k].valid = (k < stop) && ($urandom_range(0, 2) == 0);
      s.regions[k].length = 9'($urandom_range(1, 100));
      s.node_trail[k] = NODE_W'($urandom());
    end
    s.node_valid = STAGES'((1 << stop) - 1);
    s.csum.outer = outer_check_t'($urandom());
    s.csum.outer.valid = (stop > 0) && ($urandom_range(0, 2) != 0);
    s.csum.outer.stage = STAGE_W'($urandom_range(0, (stop > 0) ? stop - 1 : 0));
    s.par = par_report_t'($urandom());
    s.cursor = CURSOR_W'($urandom_range(0, 256));
    if (s.exc != EXC_NO_ROOT && $urandom_range(0, 3) == 0) begin
      s.resumed = 1'b1;
      s.resume_stage = STAGE_W'($urandom_range(0, STAGES - 1));
      s.exc = EXC_NONE;
    end
    return s;
  endfunction

  // engine answers as the engine contract allows them. records at and after a failing tlv are
  // invalid. the stub answers nothing, and an invalid answer may carry any fields
  function automatic answer_t random_answer(input slot_t s, input logic stub);
    answer_t a;
    pick_t   p;
    p = pick_regions(s);
    for (int n = 0; n < TLV_ENGINES; n++) begin
      int failing;
      a[n] = '0;
      if (!parse_request(p, n) || stub) begin
        if ($urandom_range(0, 3) == 0) a[n] = tlv_result_t'({$urandom(), $urandom(), $urandom()});
        for (int r = 0; r < TLV_RECORDS; r++) begin
          a[n].records[r] = record_t'($urandom());
        end
        a[n].valid = 1'b0;
        continue;
      end
      a[n].valid = 1'b1;
      case ($urandom_range(
          0, 9
      ))
        0, 1: a[n].exc = EXC_TLV_LENGTH;
        2: a[n].exc = EXC_TLV_LIMIT;
        default: a[n].exc = EXC_NONE;
      endcase
      failing = (a[n].exc == EXC_NONE) ? TLV_RECORDS : $urandom_range(0, TLV_RECORDS);
      for (int r = 0; r < TLV_RECORDS; r++) begin
        record_t rec;
        int depth;
        int source;
        int md_off;
        int length;
        depth  = ($urandom_range(0, 39) == 0) ? 3 : int'(p.region[n].depth);
        source = int'(p.region[n].offset) + $urandom_range(0, 63);
        source += ($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) : $urandom_range(0, 15);
        md_off = $urandom_range(0, 31);
        length = $urandom_range(1, 16);
        rec = make_record(1'($urandom()), depth, md_off, length, 1'b0, MD_IMM_W'(source));
        rec.valid = (r < failing) && ($urandom_range(0, 2) != 0);
        a[n].records[r] = rec;
      end
    end
    return a;
  endfunction

  // scoreboard
  expect_t shadow    [  PIPE_LATENCY];
  int      errors;
  int      checked;
  int      validated;
  int      outer_pending;
  int      cycle;
  int      packet_id;

  answer_t answers   [LAT_TLV_ENGINE];

  task automatic clear_shadow();
    for (int i = 0; i < PIPE_LATENCY; i++) begin
      shadow[i].valid = 1'b0;
      shadow[i].status = '0;
      shadow[i].ip_pending = 1'b0;
      shadow[i].ip_end = '0;
      shadow[i].node_valid = '0;
      shadow[i].node_trail = '0;
      shadow[i].par = '0;
      shadow[i].id = -1;
      for (int b = 0; b < MD_BYTES; b++) shadow[i].md[b] = 8'h00;
    end
    for (int i = 0; i < LAT_TLV_ENGINE; i++) answers[i] = '0;
    engine_result = '0;
  endtask

  task automatic check_output();
    expect_t e;
    e = shadow[PIPE_LATENCY-1];
    if (out.valid !== e.valid) begin
      errors++;
      $display("cycle %0d: valid %0b, expected %0b (packet %0d)", cycle, out.valid, e.valid, e.id);
      return;
    end
    for (int b = 0; b < MD_BYTES; b++) begin
      if (out.md[8*b+:8] !== e.md[b]) begin
        errors++;
        $display("cycle %0d packet %0d: md byte %0d is %02x, expected %02x", cycle, e.id, b,
                 out.md[8*b+:8], e.md[b]);
        return;
      end
    end
    if (out.status !== e.status) begin
      errors++;
      $display("cycle %0d packet %0d: status %h, expected %h", cycle, e.id, out.status, e.status);
      return;
    end
    if (e.valid && (out.ip_length.pending !== e.ip_pending ||
                    (e.ip_pending && out.ip_length.ip_end !== e.ip_end))) begin
      errors++;
      $display("cycle %0d packet %0d: ip length %h, expected pending %0b end %0d", cycle, e.id,
               out.ip_length, e.ip_pending, e.ip_end);
      return;
    end
    if (report.valid !== e.valid || report.status !== e.status ||
        report.node_valid !== e.node_valid || report.node_trail !== e.node_trail ||
        report.par !== e.par) begin
      errors++;
      $display("cycle %0d packet %0d: report %h, expected nodes %h trail %h par %h", cycle, e.id,
               report, e.node_valid, e.node_trail, e.par);
      return;
    end
    if (e.valid) checked++;
    if (e.valid && e.status[4:0] == EXC_VALIDATION) validated++;
    if (e.valid && e.ip_pending) outer_pending++;
  endtask

  // engine requests follow the slot in the same cycle
  task automatic check_requests(input slot_t s);
    pick_t p;
    p = pick_regions(s);
    for (int n = 0; n < TLV_ENGINES; n++) begin
      region_t want;
      want = p.region[n];
      want.valid = parse_request(p, n);
      if (engine_region[n].valid !== want.valid || (want.valid && engine_region[n] !== want)) begin
        errors++;
        $display("cycle %0d: engine %0d request %h, expected %h", cycle, n, engine_region[n], want);
      end
    end
  endtask

  // drive the next input, the answer for a slot follows it by the engine latency
  task automatic drive(input slot_t s, input answer_t a, input logic go);
    stim = s;
    advance = go;
    #1;
    check_requests(s);
    if (go) begin
      engine_result = answers[LAT_TLV_ENGINE-1];
      for (int i = LAT_TLV_ENGINE - 1; i > 0; i--) answers[i] = answers[i-1];
      answers[0] = a;
      for (int i = PIPE_LATENCY - 1; i > 0; i--) shadow[i] = shadow[i-1];
      shadow[0] = model(s, a, packet_id);
      packet_id++;
    end
  endtask

  // one cycle: check what the last edge produced, then drive the next input
  task automatic step(input slot_t s, input answer_t a, input logic go);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST md_assemble FAIL watchdog");
      $fatal(1);
    end
    check_output();
    drive(s, a, go);
  endtask

  task automatic send(input slot_t s);
    step(s, '0, 1'b1);
  endtask

  task automatic send_random(input slot_t s, input logic go);
    step(s, random_answer(s, $urandom_range(0, 9) == 0), go);
  endtask

  task automatic flush();
    slot_t idle;
    idle = '0;
    for (int i = 0; i < PIPE_LATENCY + 1; i++) step(idle, '0, 1'b1);
  endtask

  // hand-computed bytes, independent of the model
  task automatic expect_bytes(input int first, input logic [7:0] bytes[$]);
    for (int i = 0; i < bytes.size(); i++) begin
      if (out.md[8*(first+i)+:8] !== bytes[i]) begin
        errors++;
        $display("directed: md byte %0d is %02x, expected %02x", first + i, out.md[8*(first+i)+:8],
                 bytes[i]);
      end
    end
  endtask

  // status fields by hand, -1 skips a field
  task automatic expect_status(input int exc, input int hdr_count, input int region_valid);
    if (exc >= 0 && int'(out.status.exc) != exc) begin
      errors++;
      $display("directed: exception %0d, expected %0d", out.status.exc, exc);
    end
    if (hdr_count >= 0 && int'(out.status.hdr_count) != hdr_count) begin
      errors++;
      $display("directed: header count %0d, expected %0d", out.status.hdr_count, hdr_count);
    end
    if (region_valid >= 0 && int'(out.status.region_valid) != region_valid) begin
      errors++;
      $display("directed: region valid %03x, expected %03x", out.status.region_valid, region_valid);
    end
  endtask

  task automatic run_tlv(input slot_t s, input answer_t a, input int first,
                         input logic [7:0] bytes[$], input int exc, input int hdr_count,
                         input int region_valid);
    slot_t idle;
    idle = '0;
    step(s, a, 1'b1);
    for (int i = 0; i < PIPE_LATENCY - 1; i++) step(idle, '0, 1'b1);
    @(negedge clk);
    expect_bytes(first, bytes);
    expect_status(exc, hdr_count, region_valid);
    cycle++;
    check_output();
    drive(idle, '0, 1'b1);
  endtask

  task automatic run_directed(input slot_t s, input int first, input logic [7:0] bytes[$]);
    run_tlv(s, '0, first, bytes, -1, -1, -1);
  endtask

  function automatic region_t make_region(input int offset, input int length, input int node_id,
                                          input int cursor, input int depth);
    region_t region;
    region = '0;
    region.valid = 1'b1;
    region.offset = 8'(offset);
    region.length = 9'(length);
    region.node_id = NODE_W'(node_id);
    region.cursor = CURSOR_W'(cursor);
    region.depth = DEPTH_W'(depth);
    return region;
  endfunction

  // second-pass tail: the walk merged onto the head lane's partial result
  localparam int PARTIAL_AT = LAT_TLV;
  localparam int SECOND_PACKETS = 3000;

  slot_t                          second_stim;
  region_t      [TLV_ENGINES-1:0] second_region;
  answer_t                        second_result;
  lane_out_t                      second_partial;
  lane_out_t                      second_out;
  walk_report_t                   second_report;
  logic                           second_advance;

  rpe_lane_tail #(
      .PASS(1)
  ) u_second (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (second_advance),
      .slot         (second_stim),
      .engine_region(second_region),
      .engine_result(second_result),
      .hash_prof    ('0),
      .partial      (second_partial),
      .out          (second_out),
      .report       (second_report)
  );

  typedef struct {
    logic                          valid;
    logic [7:0]                    md[MD_BYTES];
    status_t                       status;
    l4_part_t [L4_CHECKS-1:0]      l4;
    logic                          ip_pending;
    logic [IP_END_W-1:0]           ip_end;
    logic [STAGES-1:0]             node_valid;
    logic [STAGES-1:0][NODE_W-1:0] node_trail;
    par_report_t                   par;
    int                            id;
  } second_expect_t;

  function automatic logic below_handover(input slot_t s, input pick_t p, input int e);
    return p.present[e] && (p.stage[e] < int'(s.resume_stage));
  endfunction

  function automatic second_expect_t second_model(input slot_t s, input answer_t a,
                                                  input lane_out_t partial, input int id);
    second_expect_t e;
    pick_t p;
    int fail;
    int stop;
    int c;
    int j;
    int position;
    logic parsed_at[STAGES];
    e.valid = s.valid && partial.valid && partial.status.resumed;
    e.id = id;
    e.status = '0;
    e.l4 = '0;
    e.ip_pending = 1'b0;
    e.ip_end = '0;
    e.node_valid = '0;
    e.node_trail = '0;
    e.par = '0;
    for (int i = 0; i < MD_BYTES; i++) e.md[i] = 8'h00;
    if (!e.valid) return e;
    c = int'(s.base);
    j = int'(s.resume_stage);

    // regions below the handover were parsed by the head lane and count as clean
    p = pick_regions(s);
    fail = -1;
    stop = STAGES - 1;
    for (int k = 0; k < STAGES; k++) parsed_at[k] = 1'b0;
    for (int n = 0; n < TLV_ENGINES; n++) begin
      if (below_handover(s, p, n)) begin
        if (parse_request(p, n)) parsed_at[p.stage[n]] = 1'b1;
        continue;
      end
      if (!a[n].valid) continue;
      parsed_at[p.stage[n]] = 1'b1;
      if (fail < 0 && a[n].exc != EXC_NONE) begin
        fail = n;
        stop = p.stage[n];
      end
    end

    // the partial block, then this pass's records in walk order
    for (int i = 0; i < MD_BYTES; i++) e.md[i] = partial.md[8*i+:8];
    for (int k = 0; k <= stop; k++) begin
      for (int r = 0; r < RULES; r++) write_record(e.md, s, s.records[k][r]);
      for (int n = 0; n < TLV_ENGINES; n++) begin
        if (!a[n].valid || p.stage[n] != k || below_handover(s, p, n)) continue;
        if (fail >= 0 && n > fail) continue;
        for (int r = 0; r < TLV_RECORDS; r++) write_record(e.md, s, a[n].records[r]);
      end
    end

    e.status.exc = s.exc;
    e.status.epoch = s.epoch;
    if (s.exc == EXC_CONDITION) e.status.cond_code = s.cond_code;
    if (s.exc == EXC_VALIDATION) begin
      e.status.ext.validator = s.validator;
      e.status.ext.validation_rule = s.validation_rule;
    end
    e.status.trunc = partial.status.trunc;
    e.status.mac_err = partial.status.mac_err;
    e.status.gap = partial.status.gap;
    e.status.full = partial.status.full;
    e.status.win_len = partial.status.win_len;
    e.status.parity_err = s.parity_err;
    e.status.stop_node = s.stop_node;
    e.status.hdr_count = s.hdr_count;
    e.status.depth = s.depth;
    position = c + int'(s.stop_cursor);
    if (fail >= 0) begin
      e.status.exc = a[fail].exc;
      e.status.stop_node = p.region[fail].node_id;
      e.status.hdr_count = 4'(stop + 1);
      e.status.depth = p.region[fail].depth;
      e.status.cond_code = '0;
      e.status.ext.validator = VALID_NONE;
      e.status.ext.validation_rule = '0;
      position = c + int'(p.region[fail].cursor);
    end
    e.status.stop_cursor = CURSOR_W'(position % 512);
    e.status.stop_cursor_hi = (position >= 512);
    for (int k = 0; k <= stop; k++) begin
      if (s.regions[k].valid && !parsed_at[k]) begin
        position = int'(s.regions[k].offset) + ((k >= j) ? c : 0);
        e.status.region_valid[k] = 1'b1;
        e.status.region[k].offset = 8'(position % 256);
        e.status.region[k].offset_hi = (position >= 256);
        e.status.region[k].length = s.regions[k].length;
      end
    end
    e.status.tlv_unparsed = |e.status.region_valid;
    e.status.resumed = 1'b1;
    e.status.resume_stage = s.resume_stage;
    e.status.resume_cursor = s.base;

    // checks of first-pass nodes come from the partial result
    for (int i = 0; i < IP4_CHECKS; i++) begin
      if (s.csum.ip4[i].valid && int'(s.csum.ip4[i].stage) < j) begin
        e.status.ext.ip4[i] = partial.status.ext.ip4[i];
      end
    end
    for (int i = 0; i < L4_CHECKS; i++) begin
      if (s.csum.l4[i].valid && int'(s.csum.l4[i].stage) < j) e.l4[i] = partial.l4[i];
    end

    // the outer check runs on in the checksum state across both passes
    e.ip_pending = outer_counts(s, fail, stop);
    e.ip_end = s.csum.outer.ip_end;

    for (int k = 0; k <= stop; k++) begin
      e.node_valid[k] = s.node_valid[k];
      e.node_trail[k] = s.node_trail[k];
    end
    e.par = s.par;
    return e;
  endfunction

  // a resumed slot as the second-pass stages leave it: no records below the handover, and
  // first-pass checks whose window fields mean nothing here
  function automatic slot_t second_slot();
    slot_t s;
    int stop;
    s = random_slot();
    if (s.exc == EXC_NO_ROOT) s.exc = EXC_NO_TRANSITION;
    stop = $countones(s.node_valid);
    s.resumed = 1'b1;
    s.resume_stage = STAGE_W'($urandom_range(0, (stop < STAGES) ? stop : STAGES - 1));
    s.base = CURSOR_W'(($urandom_range(0, 3) == 0) ? 256 : $urandom_range(0, 256));
    s.stop_cursor = CURSOR_W'(($urandom_range(0, 3) == 0) ? 256 : $urandom_range(0, 256));
    for (int k = 0; k < STAGES; k++) begin
      if (k < int'(s.resume_stage)) begin
        for (int r = 0; r < RULES; r++) s.records[k][r].valid = 1'b0;
      end
      s.regions[k].cursor = CURSOR_W'($urandom_range(0, 256));
    end
    for (int i = 0; i < IP4_CHECKS; i++) begin
      s.csum.ip4[i] = ip4_check_t'({$urandom(), $urandom()});
      s.csum.ip4[i].valid = ($urandom_range(0, 1) == 0);
      s.csum.ip4[i].stage = STAGE_W'($urandom_range(0, int'(s.resume_stage)));
      if (!(int'(s.csum.ip4[i].stage) < int'(s.resume_stage))) s.csum.ip4[i].valid = 1'b0;
    end
    for (int i = 0; i < L4_CHECKS; i++) begin
      s.csum.l4[i] = l4_check_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      s.csum.l4[i].valid = ($urandom_range(0, 1) == 0);
      s.csum.l4[i].stage = STAGE_W'($urandom_range(0, int'(s.resume_stage)));
      if (!(int'(s.csum.l4[i].stage) < int'(s.resume_stage))) s.csum.l4[i].valid = 1'b0;
    end
    return s;
  endfunction

  // the head lane reports an outer check of a first-pass node as the slot carries it
  function automatic lane_out_t random_partial(input slot_t s);
    lane_out_t partial;
    for (int i = 0; i < $bits(lane_out_t) / 32; i++) partial[32*i+:32] = $urandom();
    partial.valid = ($urandom_range(0, 7) != 0);
    partial.status.resumed = ($urandom_range(0, 4) != 0);
    partial.ip_length.pending = s.csum.outer.valid && (s.csum.outer.stage < s.resume_stage);
    partial.ip_length.ip_end = s.csum.outer.ip_end;
    return partial;
  endfunction

  // engines answer only regions at or above the handover
  function automatic answer_t second_answer(input slot_t s);
    answer_t a;
    pick_t   p;
    a = random_answer(s, 1'b0);
    p = pick_regions(s);
    for (int n = 0; n < TLV_ENGINES; n++) begin
      if (below_handover(s, p, n)) a[n].valid = 1'b0;
    end
    return a;
  endfunction

  second_expect_t second_shadow [PIPE_LATENCY];
  answer_t        second_answers[LAT_TLV_ENGINE];
  lane_out_t      second_partials[PARTIAL_AT];
  int             second_checked;
  int             second_validated;
  int             second_outer;
  int             second_dropped;
  int             second_high;
  int             second_skipped;

  task automatic second_clear();
    for (int i = 0; i < PIPE_LATENCY; i++) begin
      second_shadow[i].valid = 1'b0;
      second_shadow[i].status = '0;
      second_shadow[i].l4 = '0;
      second_shadow[i].ip_pending = 1'b0;
      second_shadow[i].ip_end = '0;
      second_shadow[i].node_valid = '0;
      second_shadow[i].node_trail = '0;
      second_shadow[i].par = '0;
      second_shadow[i].id = -1;
      for (int b = 0; b < MD_BYTES; b++) second_shadow[i].md[b] = 8'h00;
    end
    for (int i = 0; i < LAT_TLV_ENGINE; i++) second_answers[i] = '0;
    for (int i = 0; i < PARTIAL_AT; i++) second_partials[i] = '0;
    second_result  = '0;
    second_partial = '0;
  endtask

  task automatic second_check();
    second_expect_t e;
    e = second_shadow[PIPE_LATENCY-1];
    if (second_out.valid !== e.valid) begin
      errors++;
      $display("cycle %0d: second valid %0b, expected %0b (packet %0d)", cycle, second_out.valid,
               e.valid, e.id);
      return;
    end
    for (int b = 0; b < MD_BYTES; b++) begin
      if (second_out.md[8*b+:8] !== e.md[b]) begin
        errors++;
        $display("cycle %0d packet %0d: second md byte %0d is %02x, expected %02x", cycle, e.id,
                 b, second_out.md[8*b+:8], e.md[b]);
        return;
      end
    end
    if (second_out.status !== e.status || second_out.l4 !== e.l4) begin
      errors++;
      $display("cycle %0d packet %0d: second status %h l4 %h, expected %h %h", cycle, e.id,
               second_out.status, second_out.l4, e.status, e.l4);
      return;
    end
    if (e.valid && (second_out.ip_length.pending !== e.ip_pending ||
                    (e.ip_pending && second_out.ip_length.ip_end !== e.ip_end))) begin
      errors++;
      $display("cycle %0d packet %0d: second ip length %h, expected pending %0b end %0d", cycle,
               e.id, second_out.ip_length, e.ip_pending, e.ip_end);
      return;
    end
    if (second_report.valid !== e.valid || second_report.status !== e.status ||
        second_report.node_valid !== e.node_valid || second_report.node_trail !== e.node_trail ||
        second_report.par !== e.par) begin
      errors++;
      $display("cycle %0d packet %0d: second report %h", cycle, e.id, second_report);
      return;
    end
    if (e.valid) begin
      second_checked++;
      if (e.status.exc == EXC_VALIDATION) second_validated++;
      if (e.ip_pending) second_outer++;
      if (e.status.stop_cursor_hi) second_high++;
      for (int k = 0; k < STATUS_REGIONS; k++) begin
        if (e.status.region[k].offset_hi) second_high++;
      end
    end
  endtask

  task automatic second_drive(input slot_t s, input answer_t a, input lane_out_t partial,
                              input logic go);
    pick_t p;
    second_stim = s;
    second_advance = go;
    second_partial = second_partials[PARTIAL_AT-1];
    #1;
    p = pick_regions(s);
    for (int n = 0; n < TLV_ENGINES; n++) begin
      region_t want;
      want = p.region[n];
      want.valid = parse_request(p, n) && !below_handover(s, p, n);
      if (s.valid && below_handover(s, p, n) && parse_request(p, n) && go) second_skipped++;
      if (second_region[n].valid !== want.valid || (want.valid && second_region[n] !== want)) begin
        errors++;
        $display("cycle %0d: second engine %0d request %h, expected %h", cycle, n,
                 second_region[n], want);
      end
    end
    if (go) begin
      second_result = second_answers[LAT_TLV_ENGINE-1];
      for (int i = LAT_TLV_ENGINE - 1; i > 0; i--) second_answers[i] = second_answers[i-1];
      second_answers[0] = a;
      for (int i = PARTIAL_AT - 1; i > 0; i--) second_partials[i] = second_partials[i-1];
      second_partials[0] = partial;
      for (int i = PIPE_LATENCY - 1; i > 0; i--) second_shadow[i] = second_shadow[i-1];
      second_shadow[0] = second_model(s, a, partial, packet_id);
      if (s.valid && !second_shadow[0].valid) second_dropped++;
      packet_id++;
    end
  endtask

  task automatic second_step(input slot_t s, input logic go);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST md_assemble FAIL watchdog");
      $fatal(1);
    end
    second_check();
    second_drive(s, second_answer(s), random_partial(s), go);
  endtask

  task automatic run_second();
    slot_t idle;
    idle = '0;
    second_checked = 0;
    second_validated = 0;
    second_outer = 0;
    second_dropped = 0;
    second_high = 0;
    second_skipped = 0;
    for (int n = 0; n < SECOND_PACKETS; n++) second_step(second_slot(), $urandom_range(0, 4) != 0);

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int n = 0; n < 3; n++) second_step(second_slot(), 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    second_stim = '0;
    @(negedge clk);
    rst_n = 1'b1;
    second_clear();
    if (second_out !== '0) begin
      errors++;
      $display("second output not cleared by reset");
    end
    for (int n = 0; n < 200; n++) second_step(second_slot(), 1'b1);
    for (int n = 0; n < PIPE_LATENCY + 1; n++) second_step(idle, 1'b1);

    $display("second pass: %0d blocks checked, %0d dropped, %0d skipped regions, %0d high bits",
             second_checked, second_dropped, second_skipped, second_high);
    $display("second pass: %0d validation stops, %0d outer ip ends pending", second_validated,
             second_outer);
    if (second_checked < SECOND_PACKETS / 3 || second_dropped < 100 || second_skipped < 100 ||
        second_high < 100 || second_validated < 50 || second_outer < 100) begin
      errors++;
      $display("too few of some second-pass case");
    end
  endtask

  initial begin
    slot_t   s;
    answer_t a;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20261220 + 32'(seed) - 1));
    errors = 0;
    checked = 0;
    validated = 0;
    outer_pending = 0;
    cycle = 0;
    packet_id = 0;
    clear_shadow();
    second_clear();
    stim = '0;
    second_stim = '0;
    advance = 1'b1;
    second_advance = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // later record wins byte by byte, within a stage and across stages
    s = base_slot();
    s.records[0][0] = make_record(1'b0, 0, 0, 8, 1'b0, 16);
    s.records[0][1] = make_record(1'b0, 0, 4, 8, 1'b1, 16'hbeef);
    s.records[5][3] = make_record(1'b0, 0, 6, 2, 1'b1, 16'h1234);
    run_directed(s, 0,
                 '{
                     8'h4a,
                     8'h4b,
                     8'h48,
                     8'h49,
                     8'hef,
                     8'hbe,
                     8'h34,
                     8'h12,
                     8'h00,
                     8'h00,
                     8'h00,
                     8'h00,
                     8'h00
                 });

    // frames by depth
    s = base_slot();
    s.records[1][0] = make_record(1'b1, 0, 0, 2, 1'b1, 16'h0a0b);
    s.records[2][0] = make_record(1'b1, 1, 0, 2, 1'b1, 16'h0c0d);
    s.records[3][0] = make_record(1'b1, 2, 30, 2, 1'b1, 16'h0e0f);
    s.records[3][1] = make_record(1'b0, 2, 31, 1, 1'b1, 16'h0077);
    run_directed(s, 31, '{8'h77, 8'h0b, 8'h0a});
    run_directed(s, 64, '{8'h0d, 8'h0c, 8'h00});
    run_directed(s, 126, '{8'h0f, 8'h0e});

    // area end clipping, nothing spills into the next area
    s = base_slot();
    s.records[0][0] = make_record(1'b0, 0, 28, 16, 1'b0, 0);
    s.records[0][1] = make_record(1'b1, 0, 29, 16, 1'b0, 100);
    run_directed(s, 28, '{8'h5a, 8'h5b, 8'h58, 8'h59, 8'h00, 8'h00});
    run_directed(s, 61, '{8'h3e, 8'h3f, 8'h3c, 8'h00});

    // immediates are little-endian, bytes past the second are zero
    s = base_slot();
    s.records[4][2] = make_record(1'b0, 0, 10, 4, 1'b1, 16'hbeef);
    s.records[4][3] = make_record(1'b0, 0, 20, 1, 1'b1, 16'hbeef);
    run_directed(s, 10, '{8'hef, 8'hbe, 8'h00, 8'h00});
    run_directed(s, 20, '{8'hef, 8'h00});

    // window source at or past offset 256 reads zero
    s = base_slot();
    s.records[2][0] = make_record(1'b0, 0, 0, 16, 1'b0, 250);
    s.records[2][1] = make_record(1'b0, 0, 16, 4, 1'b0, 300);
    s.records[2][2] = make_record(1'b1, 0, 0, 2, 1'b0, 16'h0103);
    s.records[2][3] = make_record(1'b1, 1, 0, 2, 1'b0, 255);
    run_directed(s, 0,
                 '{
                     8'ha0,
                     8'ha1,
                     8'ha6,
                     8'ha7,
                     8'ha4,
                     8'ha5,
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
                     8'h00,
                     8'h00,
                     8'h00
                 });
    run_directed(s, 32, '{8'h00, 8'h00, 8'h00, 8'h00});
    run_directed(s, 64, '{8'ha5, 8'h00});

    // stop point, later stages carry invalid records
    s = base_slot();
    s.exc = EXC_NO_TRANSITION;
    for (int k = 0; k < STAGES; k++) begin
      s.records[k][0] = make_record(1'b0, 0, k, 1, 1'b1, 16'(16 + k));
      s.records[k][0].valid = (k < 4);
    end
    run_directed(s, 0, '{8'h10, 8'h11, 8'h12, 8'h13, 8'h00, 8'h00, 8'h00, 8'h00});

    // no root gives an empty block and walk position
    s = base_slot();
    s.exc = EXC_NO_ROOT;
    s.records[0][0] = make_record(1'b0, 0, 0, 4, 1'b1, 16'hffff);
    s.regions[3].valid = 1'b1;
    run_directed(s, 0, '{8'h00, 8'h00, 8'h00, 8'h00});

    // tlv records sit between their node's records and the next node's
    s = base_slot();
    s.hdr_count = 4'd6;
    s.node_valid = 12'h03f;
    s.records[0][0] = make_record(1'b0, 0, 0, 2, 1'b1, 16'h1111);
    s.records[1][0] = make_record(1'b0, 0, 2, 1, 1'b1, 16'h2222);
    s.records[5][0] = make_record(1'b0, 0, 4, 1, 1'b1, 16'h0033);
    s.regions[0] = make_region(20, 8, 5, 0, 0);
    s.regions[3] = make_region(40, 12, 7, 38, 0);
    a = '0;
    a[0].valid = 1'b1;
    a[0].records[0] = make_record(1'b0, 0, 1, 2, 1'b0, 16);
    a[0].records[1] = make_record(1'b0, 0, 8, 1, 1'b0, 16);
    a[0].records[5] = make_record(1'b0, 0, 8, 1, 1'b0, 17);
    a[1].valid = 1'b1;
    a[1].records[0] = make_record(1'b0, 0, 2, 3, 1'b0, 32);
    run_tlv(s, a, 0, '{8'h11, 8'h4a, 8'h7a, 8'h7b, 8'h33, 8'h00, 8'h00, 8'h00, 8'h4b}, EXC_NONE, 6,
            0);

    // a failing tlv in the first region drops later stages and the second region
    a[0].exc = EXC_TLV_LENGTH;
    a[0].records[1].valid = 1'b0;
    a[0].records[5].valid = 1'b0;
    run_tlv(s, a, 0, '{8'h11, 8'h4a, 8'h4b, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00},
            EXC_TLV_LENGTH, 1, 0);

    // a failing tlv in the second region keeps the first region whole
    a[0].exc = EXC_NONE;
    a[0].records[5].valid = 1'b1;
    a[1].exc = EXC_TLV_LIMIT;
    s.regions[7] = make_region(90, 80, 9, 88, 1);
    s.records[4][1] = make_record(1'b0, 0, 5, 1, 1'b1, 16'h0044);
    run_tlv(s, a, 0, '{8'h11, 8'h4a, 8'h7a, 8'h7b, 8'h78, 8'h00, 8'h00, 8'h00, 8'h4b},
            EXC_TLV_LIMIT, 4, 0);

    // both fail, the first engine's exception stands
    a[0].exc = EXC_TLV_LIMIT;
    a[1].exc = EXC_TLV_LENGTH;
    run_tlv(s, a, 0, '{8'h11, 8'h4a, 8'h4b, 8'h00, 8'h00}, EXC_TLV_LIMIT, 1, 0);

    // unanswered regions and a region past the engines stay in the status word
    a = '0;
    run_tlv(s, a, 0, '{8'h11, 8'h11, 8'h22, 8'h00, 8'h33, 8'h44}, EXC_NONE, 6, 12'h089);

    // a long first region is not parsed, the second engine still takes the next one
    s.regions[0].length = 9'd65;
    a[1].valid = 1'b1;
    a[1].records[0] = make_record(1'b0, 0, 2, 3, 1'b0, 32);
    run_tlv(s, a, 0, '{8'h11, 8'h11, 8'h7a, 8'h7b, 8'h33, 8'h44}, EXC_NONE, 6, 12'h081);

    // exceptions at every stage pair and in either engine
    for (int first = 0; first < STAGES; first++) begin
      for (int second = first; second <= STAGES; second++) begin
        for (int failing = -1; failing < TLV_ENGINES; failing++) begin
          int stop;
          s = random_slot();
          s.valid = 1'b1;
          s.exc = EXC_NO_TRANSITION;
          stop = (second < STAGES) ? second + 1 : first + 1;
          for (int k = 0; k < STAGES; k++) begin
            for (int r = 0; r < RULES; r++) s.records[k][r].valid = (k < stop);
            s.regions[k].valid  = (k == first) || (k == second);
            s.regions[k].length = 9'($urandom_range(1, 64));
          end
          s.node_valid = STAGES'((1 << stop) - 1);
          a = random_answer(s, 1'b0);
          for (int n = 0; n < TLV_ENGINES; n++) begin
            if (a[n].valid) a[n].exc = (n == failing) ? EXC_TLV_LENGTH : EXC_NONE;
          end
          step(s, a, 1'b1);
        end
      end
    end
    flush();

    // random traffic with stalls
    for (int n = 0; n < RANDOM_PACKETS; n++) begin
      send_random(random_slot(), ($urandom_range(0, 4) != 0));
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int n = 0; n < 3; n++) send_random(random_slot(), 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    stim  = '0;
    @(negedge clk);
    rst_n = 1'b1;
    clear_shadow();
    if (out !== '0) begin
      errors++;
      $display("output not cleared by reset");
    end
    for (int n = 0; n < 200; n++) send_random(random_slot(), 1'b1);
    flush();

    // the second-pass tail, with the head tail idle
    run_second();

    $display("%0d blocks checked, %0d validation stops, %0d outer ip ends pending", checked,
             validated, outer_pending);
    if (validated < 50 || outer_pending < 100) begin
      errors++;
      $display("too few validation stops or outer ip ends");
    end
    if (errors == 0 && checked > RANDOM_PACKETS / 2) begin
      $display("TEST md_assemble PASS");
      $finish;
    end else begin
      $display("TEST md_assemble FAIL %0d mismatches, %0d blocks checked", errors, checked);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST md_assemble FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
