module tb_stats;
  import rpe_pkg::*;

  // register map as the interface document gives it
  localparam logic [11:0] A_PAR_STATUS = 12'h080;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h084;
  localparam logic [11:0] A_PAR_COUNT = 12'h088;
  localparam logic [11:0] A_STATS_CTRL = 12'h400;
  localparam logic [11:0] A_PKT_IN = 12'h480;
  localparam logic [11:0] A_PKT_OUT = 12'h488;
  localparam logic [11:0] A_IP4_BAD = 12'h490;
  localparam logic [11:0] A_L4_BAD = 12'h498;
  localparam logic [11:0] A_L4_UNVERIFIED = 12'h4a0;
  localparam logic [11:0] A_RESUMED = 12'h4a8;
  localparam logic [11:0] A_IP_LENGTH_BAD = 12'h4b0;
  localparam logic [11:0] A_EXC = 12'h500;
  localparam logic [11:0] A_NODE = 12'h600;

  localparam int TB_NODES = 64;
  localparam int TB_CODES = 16;
  localparam int PRODUCED_CODES = 14;
  localparam int VALIDATION_CODE = 13;
  localparam int TB_STAGES = 12;
  localparam int COUNTERS = TB_NODES + TB_CODES + 7;
  localparam int IN_INDEX = TB_NODES + TB_CODES;
  localparam int OUT_INDEX = IN_INDEX + 1;
  localparam int IP4_BAD_INDEX = OUT_INDEX + 1;
  localparam int L4_BAD_INDEX = OUT_INDEX + 2;
  localparam int L4_UNVERIFIED_INDEX = OUT_INDEX + 3;
  localparam int RESUMED_INDEX = OUT_INDEX + 4;
  localparam int IP_LENGTH_BAD_INDEX = OUT_INDEX + 5;
  localparam int READ_AGE = 4;
  localparam int CYCLES = 40000;
  localparam int SEED = 17;
  localparam longint VALUE_MOD = 64'h1_0000_0000_0000;
  // one report and one packet per segment and cycle, four in the 800GbE build
  localparam int TB_SEGMENTS = SEGMENTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic advance;
  logic [TB_SEGMENTS-1:0] admit;
  logic [TB_SEGMENTS-1:0] tx_start;
  logic [TB_SEGMENTS-1:0] tx_end;
  logic [4*TB_SEGMENTS-1:0] tx_l4;
  logic [2*TB_SEGMENTS-1:0] tx_iplen;
  logic irq;
  walk_report_t drive[TB_SEGMENTS];

  always #5 clk = !clk;

  rpe_report_if report_if[TB_SEGMENTS] ();
  rpe_reg_if stats_regs ();
  rpe_reg_if par_regs ();

  for (genvar s = 0; s < TB_SEGMENTS; s++) begin : g_report
    assign report_if[s].report = drive[s];
  end

  rpe_stats u_stats (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .report  (report_if),
      .admit   (admit),
      .tx_start(tx_start),
      .tx_end  (tx_end),
      .tx_l4   (tx_l4),
      .tx_ip_length(tx_iplen),
      .regs    (stats_regs.block)
  );

  rpe_par_capture u_par (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .report  (report_if),
      .regs    (par_regs.block),
      .irq     (irq)
  );

  // The ip length results come from a xorshift stream of their own, so that the other events
  // stay as they were drawn before the counter was added.
  int unsigned iplen_state = 32'h6a09e667;

  function automatic int unsigned iplen_draw();
    iplen_state ^= iplen_state << 13;
    iplen_state ^= iplen_state >> 17;
    iplen_state ^= iplen_state << 5;
    return iplen_state;
  endfunction

  // reference counts after the events of each cycle, restarted by a clear
  longint count_after[CYCLES+8][COUNTERS];
  int clear_cycle = -100;
  int cycle = 0;

  // parity reference
  logic par_error;
  logic par_overflow;
  logic [3:0] par_table;
  logic [3:0] par_stage;
  logic [4:0] par_index;
  longint par_count;
  logic irq_enable;

  int errors = 0;
  int reads = 0;
  int exact_reads = 0;
  int full_rate_cycles = 0;
  int par_reports = 0;
  string first_error = "";

  function automatic void fail(input string message);
    if (errors == 0) first_error = message;
    if (errors < 10) $display("error at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic int counter_of(input logic [11:0] address);
    if (address[11:3] == A_PKT_IN[11:3]) return IN_INDEX;
    if (address[11:3] == A_PKT_OUT[11:3]) return OUT_INDEX;
    if (address[11:3] == A_IP4_BAD[11:3]) return IP4_BAD_INDEX;
    if (address[11:3] == A_L4_BAD[11:3]) return L4_BAD_INDEX;
    if (address[11:3] == A_L4_UNVERIFIED[11:3]) return L4_UNVERIFIED_INDEX;
    if (address[11:3] == A_RESUMED[11:3]) return RESUMED_INDEX;
    if (address[11:3] == A_IP_LENGTH_BAD[11:3]) return IP_LENGTH_BAD_INDEX;
    if (address >= A_EXC && address < A_EXC + 12'h080) return TB_NODES + int'(address[6:3]);
    if (address >= A_NODE) return int'(address[8:3]);
    return -1;
  endfunction

  function automatic walk_report_t random_report(input logic busy);
    walk_report_t report;
    int visits;
    report = '0;
    report.valid = busy || ($urandom % 2 == 0);
    report.status.exc = exc_e'($urandom % PRODUCED_CODES);
    // header checks: 0 none, 1 good, 2 bad
    for (int k = 0; k < IP4_CHECKS; k++) report.status.ext.ip4[k] = ip4_result_e'($urandom % 3);
    report.status.resumed = ($urandom % 3 == 0);
    visits = busy ? TB_STAGES : $urandom % (TB_STAGES + 1);
    for (int k = 0; k < TB_STAGES; k++) begin
      report.node_valid[k] = k < visits;
      // a few ids get most visits, so one node can take all 24 in a cycle
      report.node_trail[k] = ($urandom % 4 == 0) ? NODE_W'($urandom) : NODE_W'($urandom % 3);
    end
    if ($urandom % 16 == 0) begin
      report.par.valid = 1'b1;
      report.par.table_id = table_e'($urandom % 4);
      report.par.stage = STAGE_W'($urandom % TB_STAGES);
      report.par.index = ENTRY_IDX_W'($urandom);
    end
    return report;
  endfunction

  // events of this cycle into the reference
  task automatic account(input logic clear);
    walk_report_t report[TB_SEGMENTS];
    report = drive;
    if (clear) begin
      for (int i = 0; i < COUNTERS; i++) count_after[cycle][i] = 0;
      clear_cycle = cycle;
    end else begin
      for (int i = 0; i < COUNTERS; i++) count_after[cycle][i] = count_after[cycle-1][i];
      for (int s = 0; s < TB_SEGMENTS; s++) begin
        if (advance && report[s].valid) begin
          count_after[cycle][TB_NODES+int'(report[s].status.exc)]++;
          for (int k = 0; k < TB_STAGES; k++) begin
            if (report[s].node_valid[k]) count_after[cycle][int'(report[s].node_trail[k])]++;
          end
        end
        if (admit[s]) count_after[cycle][IN_INDEX]++;
        if (tx_start[s]) count_after[cycle][OUT_INDEX]++;
        if (advance && report[s].valid && (report[s].status.ext.ip4[0] == IP4_BAD ||
                                           report[s].status.ext.ip4[1] == IP4_BAD)) begin
          count_after[cycle][IP4_BAD_INDEX]++;
        end
        if (advance && report[s].valid && report[s].status.resumed) begin
          count_after[cycle][RESUMED_INDEX]++;
        end
        // bits 4s+1:4s and 4s+3:4s+2, 2 bad and 3 unverified
        if (tx_end[s] && (tx_l4[4*s+:2] == 2'd2 || tx_l4[4*s+2+:2] == 2'd2)) begin
          count_after[cycle][L4_BAD_INDEX]++;
        end
        if (tx_end[s] && (tx_l4[4*s+:2] == 2'd3 || tx_l4[4*s+2+:2] == 2'd3)) begin
          count_after[cycle][L4_UNVERIFIED_INDEX]++;
        end
        // bits 2s+1:2s, 2 bad
        if (tx_end[s] && tx_iplen[2*s+:2] == 2'd2) count_after[cycle][IP_LENGTH_BAD_INDEX]++;
      end
    end

    // clears first, then the reports of the same cycle
    if (par_regs.wr_en && par_regs.wr_word == A_PAR_STATUS[11:2]) begin
      if (par_regs.wr_data[0]) begin
        par_error = 1'b0;
        par_table = '0;
        par_stage = '0;
        par_index = '0;
      end
      if (par_regs.wr_data[1]) par_overflow = 1'b0;
    end
    if (par_regs.wr_en && par_regs.wr_word == A_PAR_COUNT[11:2]) par_count = 0;
    for (int s = 0; s < TB_SEGMENTS; s++) begin
      if (advance && report[s].valid && report[s].par.valid) begin
        par_reports++;
        if (par_error) begin
          par_overflow = 1'b1;
        end else begin
          par_error = 1'b1;
          par_table = report[s].par.table_id;
          par_stage = report[s].par.stage;
          par_index = report[s].par.index;
        end
        if (par_count < 64'hffff_ffff) par_count++;
      end
    end
  endtask

  // a statistics read, checked against the counts of the last READ_AGE cycles
  task automatic check_read(input logic [11:0] address, input logic [31:0] data, input logic error,
                            input logic [15:0] hold);
    int     index;
    longint low_bound;
    longint high_bound;
    longint value;
    index = counter_of(address);
    if (address == A_STATS_CTRL) begin
      if (error || data != 0) fail("STATS_CTRL read");
      return;
    end
    if (index < 0) begin
      if (!error || data != 0) fail($sformatf("read of unmapped 0x%03h", address));
      return;
    end
    if (error) fail($sformatf("read of 0x%03h gave SLVERR", address));
    if (address[2]) return;
    pending_high_bound = count_after[cycle-1][index];
    pending_low_bound = (clear_cycle > cycle - READ_AGE) ? 0 : count_after[cycle-READ_AGE][index];
    pending_low = data;
  endtask

  // the high word completes the value, which is checked modulo 2^48
  task automatic check_value(input logic [11:0] address, input logic [31:0] data);
    longint value;
    value = longint'({data[15:0], pending_low});
    reads++;
    if (pending_low_bound == pending_high_bound) exact_reads++;
    if (value >= 64'h1_0000_0000) wide_reads++;
    if (data[31:16] != 0 || ((value - pending_low_bound) % VALUE_MOD + VALUE_MOD) % VALUE_MOD >
        ((pending_high_bound - pending_low_bound) % VALUE_MOD + VALUE_MOD) % VALUE_MOD) begin
      fail($sformatf(
           "0x%03h read 0x%012h, expected 0x%012h to 0x%012h",
           address,
           value,
           pending_low_bound,
           pending_high_bound
           ));
    end
  endtask

  // place a counter near the top of its range, with no event in flight
  task automatic preset(input int target, input longint value);
    case (target)
      0: begin
        force u_stats.g_node[1].u_counter.low = value[31:0];
        force u_stats.g_node[1].u_counter.high = value[47:32];
      end
      1: begin
        force u_stats.g_node[2].u_counter.low = value[31:0];
        force u_stats.g_node[2].u_counter.high = value[47:32];
      end
      2: begin
        force u_stats.g_exc[3].u_counter.low = value[31:0];
        force u_stats.g_exc[3].u_counter.high = value[47:32];
      end
      default: begin
        force u_stats.u_pkt_in.low = value[31:0];
        force u_stats.u_pkt_in.high = value[47:32];
      end
    endcase
  endtask

  function automatic int preset_index(input int target);
    case (target)
      0: return 1;
      1: return 2;
      2: return TB_NODES + 3;
      default: return IN_INDEX;
    endcase
  endfunction

  function automatic logic [11:0] preset_address(input int target);
    case (target)
      0: return A_NODE + 12'h008;
      1: return A_NODE + 12'h010;
      2: return A_EXC + 12'h018;
      default: return A_PKT_IN;
    endcase
  endfunction

  task automatic release_preset();
    release u_stats.g_node[1].u_counter.low;
    release u_stats.g_node[1].u_counter.high;
    release u_stats.g_node[2].u_counter.low;
    release u_stats.g_node[2].u_counter.high;
    release u_stats.g_exc[3].u_counter.low;
    release u_stats.g_exc[3].u_counter.high;
    release u_stats.u_pkt_in.low;
    release u_stats.u_pkt_in.high;
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom % 9)
      0: return A_PKT_IN + 12'(($urandom % 8) * 8);
      1, 2: return A_EXC + 12'(($urandom % TB_CODES) * 8);
      3: return 12'h400 + 12'(($urandom % 256) * 4);
      default: return A_NODE + 12'((($urandom % 4 == 0) ? $urandom % 64 : $urandom % 3) * 8);
    endcase
  endfunction

  // one cycle of the directed parity plan
  typedef struct {
    logic        wr_en;
    logic [9:0]  wr_word;
    logic [31:0] wr_data;
    logic [9:0]  rd_word;
    logic [1:0]  reports;
    logic        stalled;
  } par_step_t;

  par_step_t par_plan[$];
  int directed_combinations = 0;

  function automatic par_step_t par_step(input logic wr_en, input logic [11:0] wr_address,
                                         input logic [31:0] wr_data, input logic [11:0] rd_address,
                                         input logic [1:0] reports);
    par_step_t step;
    step.wr_en = wr_en;
    step.wr_word = wr_address[11:2];
    step.wr_data = wr_data;
    step.rd_word = rd_address[11:2];
    step.reports = reports;
    step.stalled = 1'b0;
    return step;
  endfunction

  // every start state of bits 0 and 1, against every write and every set of reports in one cycle,
  // then PAR_STATUS and PAR_COUNT read back
  task automatic plan_same_cycle();
    logic [11:0] write_address[7] = '{12'h0, A_PAR_STATUS, A_PAR_STATUS, A_PAR_STATUS, A_PAR_STATUS,
                                      A_PAR_COUNT, A_IRQ_ENABLE};
    logic [31:0] write_data[7] = '{32'h0, 32'h0, 32'h1, 32'h2, 32'h3, 32'h0, 32'h0};
    for (int state = 0; state < 4; state++) begin
      for (int write = 0; write < 7; write++) begin
        for (int reports = 0; reports < 5; reports++) begin
          par_step_t step;
          logic enable;
          enable = 1'((state + write + reports) % 2);
          par_plan.push_back(par_step(1'b1, A_PAR_STATUS, 32'h3, A_PAR_STATUS, 2'b00));
          par_plan.push_back(par_step(1'b1, A_IRQ_ENABLE, 32'(enable), A_PAR_STATUS, 2'b00));
          // state 1 is an error, 2 an error and overflow, 3 an overflow alone
          if (state != 0) par_plan.push_back(par_step(1'b0, 12'h0, 32'h0, A_PAR_STATUS, 2'b01));
          if (state >= 2) par_plan.push_back(par_step(1'b0, 12'h0, 32'h0, A_PAR_STATUS, 2'b10));
          if (state == 3) par_plan.push_back(par_step(1'b1, A_PAR_STATUS, 32'h1, A_PAR_STATUS, 2'b00));
          par_plan.push_back(par_step(1'b0, 12'h0, 32'h0, A_PAR_COUNT, 2'b00));
          step = par_step(write != 0, write_address[write], write == 6 ? 32'(!enable) :
                          write_data[write], A_PAR_STATUS, reports == 4 ? 2'b11 : 2'(reports));
          step.stalled = reports == 4;
          par_plan.push_back(step);
          par_plan.push_back(par_step(1'b0, 12'h0, 32'h0, A_PAR_STATUS, 2'b00));
          par_plan.push_back(par_step(1'b0, 12'h0, 32'h0, A_PAR_COUNT, 2'b00));
          par_plan.push_back(par_step(1'b0, 12'h0, 32'h0, A_IRQ_ENABLE, 2'b00));
          directed_combinations++;
        end
      end
    end
  endtask

  // one cycle of directed events, with the statistics port idle
  task automatic event_cycle(input logic step, input logic valid_0, input int exc_0,
                             input logic valid_1, input int exc_1, input logic [1:0] ends,
                             input logic [3:0] iplen);
    @(negedge clk);
    advance = step;
    foreach (drive[s]) drive[s] = '0;
    drive[0].valid = valid_0;
    drive[0].status.exc = exc_e'(exc_0);
    drive[1].valid = valid_1;
    drive[1].status.exc = exc_e'(exc_1);
    admit = '0;
    tx_start = '0;
    tx_end = TB_SEGMENTS'(ends);
    tx_l4 = '0;
    tx_iplen = (2 * TB_SEGMENTS)'(iplen);
    stats_regs.wr_en = 1'b0;
    stats_regs.rd_en = 1'b0;
    par_regs.wr_en = 1'b0;
    @(posedge clk);
  endtask

  // a counter read as its low word, then its high word, in two cycles
  task automatic read_counter(input logic [11:0] address, output longint value,
                              output logic error);
    logic [31:0] low;
    @(negedge clk);
    event_quiet();
    stats_regs.rd_en = 1'b1;
    stats_regs.rd_word = address[11:2];
    #1;
    low = stats_regs.rd_data;
    error = stats_regs.rd_error;
    @(negedge clk);
    stats_regs.rd_word = address[11:2] + 10'd1;
    #1;
    value = longint'({stats_regs.rd_data[15:0], low});
    error = error || stats_regs.rd_error || (stats_regs.rd_data[31:16] != 0);
    stats_regs.rd_en = 1'b0;
  endtask

  function automatic void event_quiet();
    advance = 1'b1;
    foreach (drive[s]) drive[s] = '0;
    admit = '0;
    tx_start = '0;
    tx_end = '0;
    tx_l4 = '0;
    tx_iplen = '0;
    stats_regs.wr_en = 1'b0;
    par_regs.wr_en = 1'b0;
  endfunction

  task automatic expect_counter(input logic [11:0] address, input longint want, input string name);
    longint value;
    logic   error;
    read_counter(address, value, error);
    if (error || value != want) begin
      fail($sformatf("%s at 0x%03h read %0d (error %0b), expected %0d", name, address, value, error,
                     want));
    end
  endtask

  localparam int WIDE_EVENTS = (TB_SEGMENTS > 2) ? TB_SEGMENTS : 0;

  // After a clear, walks ending with the validation code and end segments with every ip length
  // result, each counted as the interface document gives it: a walk when it leaves in an
  // unstalled cycle, an ip length when its end segment is accepted with the result bad (2).
  task automatic directed_counts();
    release_preset();
    $asserton;
    @(negedge clk);
    event_quiet();
    stats_regs.wr_en = 1'b1;
    stats_regs.wr_word = A_STATS_CTRL[11:2];
    stats_regs.wr_data = 32'h1;
    @(negedge clk);
    event_quiet();
    repeat (4) @(negedge clk);

    // validation code 13 in both lanes, one stalled, and a neighbour code
    event_cycle(1'b1, 1'b1, VALIDATION_CODE, 1'b1, VALIDATION_CODE, 2'b00, 4'h0);
    event_cycle(1'b1, 1'b1, VALIDATION_CODE, 1'b0, VALIDATION_CODE, 2'b00, 4'h0);
    event_cycle(1'b0, 1'b1, VALIDATION_CODE, 1'b1, VALIDATION_CODE, 2'b00, 4'h0);
    event_cycle(1'b1, 1'b1, 12, 1'b1, VALIDATION_CODE, 2'b00, 4'h0);

    // ip length results, segment 0 in bits 1:0: two bad ends, bad without an end, good, none,
    // unverified and bad beside a good end
    event_cycle(1'b1, 1'b0, 0, 1'b0, 0, 2'b11, {2'd2, 2'd2});
    event_cycle(1'b1, 1'b0, 0, 1'b0, 0, 2'b01, {2'd2, 2'd1});
    event_cycle(1'b1, 1'b0, 0, 1'b0, 0, 2'b10, {2'd3, 2'd2});
    event_cycle(1'b1, 1'b0, 0, 1'b0, 0, 2'b11, {2'd0, 2'd3});
    event_cycle(1'b1, 1'b0, 0, 1'b0, 0, 2'b11, {2'd1, 2'd2});
    event_cycle(1'b0, 1'b0, 0, 1'b0, 0, 2'b00, {2'd2, 2'd2});

    // with four segments, every lane and every segment in one cycle
    if (TB_SEGMENTS > 2) begin
      @(negedge clk);
      event_quiet();
      foreach (drive[s]) begin
        drive[s].valid = 1'b1;
        drive[s].status.exc = exc_e'(VALIDATION_CODE);
      end
      tx_end = '1;
      tx_iplen = {TB_SEGMENTS{2'd2}};
    end
    @(negedge clk);
    event_quiet();
    repeat (4) @(negedge clk);

    expect_counter(A_EXC + 12'(8 * VALIDATION_CODE), longint'(4 + WIDE_EVENTS), "validation walks");
    expect_counter(A_EXC + 12'(8 * 12), 1, "TLV limit walks");
    expect_counter(A_EXC + 12'(8 * 14), 0, "code 14");
    expect_counter(A_IP_LENGTH_BAD, longint'(3 + WIDE_EVENTS), "bad ip lengths");
    expect_counter(A_L4_BAD, 0, "bad L4 checks");
    expect_counter(A_RESUMED, 0, "resumed walks");
  endtask

  logic   [11:0] read_address;
  logic   [31:0] pending_low;
  longint        pending_low_bound;
  longint        pending_high_bound;
  int            wide_reads = 0;
  int            presets = 0;
  int            preset_target = -1;
  int            last_preset = -1;
  longint        preset_value;
  logic   [11:0] high_address;
  logic          high_pending;
  logic   [31:0] low_word;

  initial begin
    logic clear;
    logic par_clear;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(SEED + seed - 1));
    plan_same_cycle();
    advance = 1'b0;
    admit = '0;
    tx_start = '0;
    tx_end = '0;
    tx_l4 = '0;
    tx_iplen = '0;
    foreach (drive[s]) drive[s] = '0;
    stats_regs.wr_en = 1'b0;
    stats_regs.rd_en = 1'b0;
    stats_regs.wr_word = '0;
    stats_regs.rd_word = '0;
    stats_regs.wr_data = '0;
    par_regs.wr_en = 1'b0;
    par_regs.rd_en = 1'b0;
    par_regs.wr_word = '0;
    par_regs.rd_word = '0;
    par_regs.wr_data = '0;
    for (int i = 0; i < COUNTERS; i++) count_after[0][i] = 0;
    par_error = 1'b0;
    par_overflow = 1'b0;
    par_table = '0;
    par_stage = '0;
    par_index = '0;
    par_count = 0;
    irq_enable = 1'b0;
    high_pending = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 1; cycle < CYCLES; cycle++) begin
      logic busy;
      @(negedge clk);
      release_preset();
      $asserton;
      // bursts at the full rate, then quiet stretches where reads are exact
      busy = (cycle % 400) < 150;
      advance = busy || ($urandom % 4 != 0);
      for (int s = 0; s < TB_SEGMENTS; s++) begin
        drive[s] = ((cycle % 400) < 300) ? random_report(busy) : '0;
      end
      admit = ((cycle % 400) < 300) ? TB_SEGMENTS'($urandom) & {TB_SEGMENTS{advance}} : '0;
      tx_start = ((cycle % 400) < 300) ? TB_SEGMENTS'($urandom) : '0;
      tx_end = ((cycle % 400) < 300) ? TB_SEGMENTS'($urandom) : '0;
      tx_l4 = (4 * TB_SEGMENTS)'($urandom);
      tx_iplen = (2 * TB_SEGMENTS)'(iplen_draw());
      if (busy && advance) full_rate_cycles++;

      // statistics port
      clear = ($urandom % 500) == 0;
      stats_regs.wr_en = clear || (($urandom % 200) == 0);
      stats_regs.wr_word = clear ? A_STATS_CTRL[11:2] : 10'(random_address() >> 2);
      stats_regs.wr_data = clear ? 32'h1 : $urandom & 32'hffff_fffe;
      stats_regs.rd_en = 1'b0;
      if (high_pending) begin
        stats_regs.rd_en   = 1'b1;
        stats_regs.rd_word = high_address[11:2];
      end else if ($urandom % 3 == 0) begin
        read_address = random_address();
        // the preset counter is read often, to meet its carry in flight
        if (last_preset >= 0 && $urandom % 2 == 0) read_address = preset_address(last_preset);
        stats_regs.rd_en   = 1'b1;
        stats_regs.rd_word = read_address[11:2];
      end

      // parity port, the directed plan first
      if (par_plan.size() > 0) begin
        par_step_t step;
        step = par_plan.pop_front();
        par_regs.wr_en = step.wr_en;
        par_regs.wr_word = step.wr_word;
        par_regs.wr_data = step.wr_data;
        par_regs.rd_en = 1'b1;
        par_regs.rd_word = step.rd_word;
        for (int s = 0; s < 2; s++) begin
          drive[s].valid = drive[s].valid || step.reports[s];
          drive[s].par = '{step.reports[s], table_e'($urandom % 4), STAGE_W'($urandom % TB_STAGES),
                           TABLE_IDX_W'($urandom)};
        end
        // the plan sets the reports of lanes 0 and 1 alone
        for (int s = 2; s < TB_SEGMENTS; s++) drive[s].par.valid = 1'b0;
        advance = !step.stalled;
      end else begin
        par_clear = ($urandom % 300) == 0;
        par_regs.wr_en = par_clear || ($urandom % 100 == 0);
        par_regs.wr_word = par_clear ? A_PAR_STATUS[11:2] :
            ($urandom % 8 == 0) ? A_PAR_COUNT[11:2] :
            ($urandom % 2 == 0) ? A_IRQ_ENABLE[11:2] : 10'(12'h08c >> 2);
        par_regs.wr_data = par_clear ? 32'($urandom % 4) : $urandom;
        par_regs.rd_en = 1'b1;
        par_regs.rd_word = A_PAR_STATUS[11:2] + 10'($urandom % 4);
      end
      admit = admit & {TB_SEGMENTS{advance}};
      #1;

      // reads see the state before this cycle's writes
      if (stats_regs.rd_en) begin
        if (high_pending) begin
          if (stats_regs.rd_error) fail($sformatf("high word 0x%03h SLVERR", high_address));
          check_value(high_address, stats_regs.rd_data);
          high_pending = 1'b0;
        end else begin
          check_read(read_address, stats_regs.rd_data, stats_regs.rd_error, 16'h0);
          if (counter_of(read_address) >= 0 && !read_address[2]) begin
            high_pending = 1'b1;
            high_address = read_address + 12'h4;
          end
        end
      end
      if (stats_regs.wr_en) begin
        if (stats_regs.wr_error != (stats_regs.wr_word != A_STATS_CTRL[11:2])) begin
          fail($sformatf("write of word 0x%03h response", stats_regs.wr_word));
        end
      end

      case (par_regs.rd_word)
        A_PAR_STATUS[11:2]: begin
          if (par_regs.rd_error || par_regs.rd_data !=
              {11'd0, par_index, 4'd0, par_stage, par_table, 2'd0, par_overflow, par_error}) begin
            fail($sformatf("PAR_STATUS 0x%08h", par_regs.rd_data));
          end
        end
        A_IRQ_ENABLE[11:2]: begin
          if (par_regs.rd_error || par_regs.rd_data != {31'd0, irq_enable}) fail("IRQ_ENABLE");
        end
        A_PAR_COUNT[11:2]: begin
          if (par_regs.rd_error || longint'(par_regs.rd_data) != par_count) begin
            fail($sformatf("PAR_COUNT %0d, expected %0d", par_regs.rd_data, par_count));
          end
        end
        default: begin
          if (!par_regs.rd_error || par_regs.rd_data != 0) fail("unmapped parity word");
        end
      endcase
      if (irq != ((par_error || par_overflow) && irq_enable)) fail("irq");
      if (par_regs.wr_en && par_regs.wr_error !=
          !(par_regs.wr_word inside {A_PAR_STATUS[11:2], A_IRQ_ENABLE[11:2], A_PAR_COUNT[11:2]})) begin
        fail("parity write response");
      end

      // a preset in every other quiet stretch, so carries into the high half are counted
      preset_target = -1;
      if ((cycle % 400) >= 350 && (cycle % 400) < 390 && (cycle / 400) % 2 == 1 &&
          presets < cycle / 800 && !high_pending && !clear && !stats_regs.rd_en) begin
        preset_target = presets % 4;
        preset_value[47:32] = ($urandom % 3 == 0) ? 16'hffff : 16'($urandom);
        preset_value[31:0] = 32'hffff_ffff - 32'($urandom % 256);
        preset_value[63:48] = '0;
        // the checker's add property sees the jump, so it is off for this one edge
        $assertoff;
        preset(preset_target, preset_value);
        last_preset = preset_target;
        presets++;
      end

      account(clear);
      if (preset_target >= 0) begin
        count_after[cycle][preset_index(preset_target)] = preset_value;
      end
      if (par_regs.wr_en && par_regs.wr_word == A_IRQ_ENABLE[11:2]) begin
        irq_enable = par_regs.wr_data[0];
      end
      @(posedge clk);
    end

    directed_counts();

    $display("%0d counter reads, %0d of them exact, %0d cycles at the full rate", reads,
             exact_reads, full_rate_cycles);
    $display("%0d parity reports, %0d same-cycle parity combinations, %0d presets, %0d reads above 32 bits",
             par_reports, directed_combinations, presets, wide_reads);
    if (exact_reads == 0 || full_rate_cycles == 0 || par_reports == 0 || wide_reads == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST stats PASS");
    end else begin
      $display("TEST stats FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST stats FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
