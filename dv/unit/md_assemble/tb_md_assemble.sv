module tb_md_assemble;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  localparam int RECORDS = STAGES * RULES;
  localparam int AREA_W = $clog2(MD_FRAMES + 1);
  localparam int EXTRACT_LAT = 3;
  localparam int PIPE_LATENCY = EXTRACT_LAT + LAT_ASSEMBLE;
  localparam int RANDOM_PACKETS = 3000;
  localparam int WATCHDOG = 40000;

  logic                                                clk;
  logic                                                rst_n;
  logic                                                advance;

  slot_t                                               stim;
  status_t                                             walk_status;
  lane_out_t                                           out;

  logic      [    RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] area_data;
  logic      [    RECORDS-1:0][MD_AREA_BYTES-1:0]      area_enable;
  logic      [    RECORDS-1:0][       AREA_W-1:0]      area_select;

  logic      [EXTRACT_LAT-1:0]                         delay_valid;
  status_t   [EXTRACT_LAT-1:0]                         delay_status;

  // device under test, arranged as in the lane tail
  rpe_md_extract #(
      .RECORDS(RECORDS),
      .AREA_W (AREA_W)
  ) u_md_extract (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .window     (stim.window),
      .records    (stim.records),
      .area_data  (area_data),
      .area_enable(area_enable),
      .area_select(area_select)
  );

  rpe_status_build u_status_build (
      .slot  (stim),
      .status(walk_status)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else if (advance) begin
      delay_valid <= {delay_valid[EXTRACT_LAT-2:0], stim.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      delay_status <= {delay_status[EXTRACT_LAT-2:0], walk_status};
    end
  end

  rpe_md_assemble #(
      .GROUPS       (STAGES),
      .GROUP_RECORDS(RULES),
      .AREA_W       (AREA_W)
  ) u_md_assemble (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .valid_in   (delay_valid[EXTRACT_LAT-1]),
      .status_in  (delay_status[EXTRACT_LAT-1]),
      .area_data  (area_data),
      .area_enable(area_enable),
      .area_select(area_select),
      .out        (out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference model, written from the metadata and status rules
  typedef struct {
    logic         valid;
    logic [7:0]   md[MD_BYTES];
    logic [319:0] status;
    int           id;
  } expect_t;

  function automatic logic [7:0] window_byte(input slot_t s, input int offset);
    if (offset >= WINDOW_BYTES) return 8'h00;
    return s.window[8*offset+:8];
  endfunction

  function automatic expect_t model(input slot_t s, input int id);
    expect_t e;
    e.valid = s.valid;
    e.id = id;
    e.status = '0;
    for (int i = 0; i < MD_BYTES; i++) e.md[i] = 8'h00;
    if (!s.valid) return e;

    if (s.exc != EXC_NO_ROOT) begin
      for (int k = 0; k < STAGES; k++) begin
        for (int r = 0; r < RULES; r++) begin
          record_t rec;
          int base;
          rec = s.records[k][r];
          if (!rec.valid) continue;
          base = rec.frame ? 32 * (1 + int'(rec.depth)) : 0;
          for (int b = 0; b <= int'(rec.len_m1); b++) begin
            int position;
            logic [7:0] value;
            position = int'(rec.md_off) + b;
            if (position >= 32 || base + position >= MD_BYTES) continue;
            if (rec.immediate)
              value = (b == 0) ? rec.source[7:0] : (b == 1) ? rec.source[15:8] : 8'h00;
            else value = window_byte(s, int'(rec.source) + b);
            e.md[base+position] = value;
          end
        end
      end
    end

    e.status[4:0] = s.exc;
    e.status[17]  = s.epoch;
    if (s.exc == EXC_CONDITION) e.status[21:18] = s.cond_code;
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
      for (int k = 0; k < STAGES; k++) begin
        if (s.regions[k].valid) begin
          e.status[64+k] = 1'b1;
          e.status[80+20*k+:8] = s.regions[k].offset;
          e.status[80+20*k+8+:9] = s.regions[k].length;
        end
      end
    end
    e.status[27] = |e.status[75:64];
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
    s.stop_node = NODE_W'($urandom());
    s.stop_cursor = CURSOR_W'($urandom());
    s.hdr_count = HDR_COUNT_W'($urandom_range(0, 12));
    s.depth = DEPTH_W'($urandom_range(0, 2));
    s.exc = exc_e'($urandom_range(0, 12));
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
      s.regions[k].valid = (k < stop) && ($urandom_range(0, 3) == 0);
    end
    return s;
  endfunction

  // scoreboard
  expect_t shadow    [PIPE_LATENCY];
  int      errors;
  int      checked;
  int      cycle;
  int      packet_id;

  task automatic clear_shadow();
    for (int i = 0; i < PIPE_LATENCY; i++) begin
      shadow[i].valid = 1'b0;
      shadow[i].status = '0;
      shadow[i].id = -1;
      for (int b = 0; b < MD_BYTES; b++) shadow[i].md[b] = 8'h00;
    end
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
    if (e.valid) checked++;
  endtask

  // one cycle: check what the last edge produced, then drive the next input
  task automatic step(input slot_t s, input logic go);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST md_assemble FAIL watchdog");
      $fatal(1);
    end
    check_output();
    stim = s;
    advance = go;
    if (go) begin
      for (int i = PIPE_LATENCY - 1; i > 0; i--) shadow[i] = shadow[i-1];
      shadow[0] = model(s, packet_id);
      packet_id++;
    end
  endtask

  task automatic send(input slot_t s);
    step(s, 1'b1);
  endtask

  task automatic flush();
    slot_t idle;
    idle = '0;
    for (int i = 0; i < PIPE_LATENCY + 1; i++) step(idle, 1'b1);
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

  task automatic run_directed(input slot_t s, input int first, input logic [7:0] bytes[$]);
    slot_t idle;
    idle = '0;
    send(s);
    for (int i = 0; i < PIPE_LATENCY - 1; i++) step(idle, 1'b1);
    @(negedge clk);
    expect_bytes(first, bytes);
    cycle++;
    check_output();
    for (int i = PIPE_LATENCY - 1; i > 0; i--) shadow[i] = shadow[i-1];
    shadow[0].valid  = 1'b0;
    shadow[0].status = '0;
    for (int b = 0; b < MD_BYTES; b++) shadow[0].md[b] = 8'h00;
    @(posedge clk);
  endtask

  initial begin
    slot_t s;
    void'($urandom(32'd20261220));
    errors = 0;
    checked = 0;
    cycle = 0;
    packet_id = 0;
    clear_shadow();
    stim = '0;
    advance = 1'b1;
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

    // random traffic with stalls
    for (int n = 0; n < RANDOM_PACKETS; n++) begin
      step(random_slot(), ($urandom_range(0, 4) != 0));
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    for (int n = 0; n < 3; n++) send(random_slot());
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
    for (int n = 0; n < 200; n++) send(random_slot());
    flush();

    if (errors == 0 && checked > RANDOM_PACKETS / 2) begin
      $display("TEST md_assemble PASS");
      $finish;
    end else begin
      $display("TEST md_assemble FAIL %0d mismatches, %0d blocks checked", errors, checked);
      $fatal(1);
    end
  end

endmodule
