`timescale 1ns / 1ps

module tb_top;
  import rpe_tb_pkg::*;

  import "DPI-C" function void rpe_tb_exit(input int code);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic                            s_axis_tvalid;
  logic                            s_axis_tready;
  logic [           BEAT_BITS-1:0] s_axis_tdata;
  logic [            SEGMENTS-1:0] s_axis_tsop;
  logic [            SEGMENTS-1:0] s_axis_teop;
  logic [          8*SEGMENTS-1:0] s_axis_tcount;
  logic [            SEGMENTS-1:0] s_axis_terr;
  logic [          4*SEGMENTS-1:0] s_axis_tport;

  logic                            m_axis_tvalid;
  logic                            m_axis_tready;
  logic [           BEAT_BITS-1:0] m_axis_tdata;
  logic [            SEGMENTS-1:0] m_axis_tsop;
  logic [            SEGMENTS-1:0] m_axis_teop;
  logic [          8*SEGMENTS-1:0] m_axis_tcount;
  logic [            SEGMENTS-1:0] m_axis_terr;
  logic [          4*SEGMENTS-1:0] m_axis_tport;
  logic [            SEGMENTS-1:0] m_axis_ttrunc;
  logic [    MD_BITS*SEGMENTS-1:0] m_axis_tmeta;
  logic [STATUS_BITS*SEGMENTS-1:0] m_axis_tstatus;
  logic [          4*SEGMENTS-1:0] m_axis_tl4;
  logic [          2*SEGMENTS-1:0] m_axis_tiplen;

  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        irq;

  always #1.302 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rpe_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tsop   (s_axis_tsop),
      .s_axis_teop   (s_axis_teop),
      .s_axis_tcount (s_axis_tcount),
      .s_axis_terr   (s_axis_terr),
      .s_axis_tport  (s_axis_tport),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tsop   (m_axis_tsop),
      .m_axis_teop   (m_axis_teop),
      .m_axis_tcount (m_axis_tcount),
      .m_axis_terr   (m_axis_terr),
      .m_axis_tport  (m_axis_tport),
      .m_axis_ttrunc (m_axis_ttrunc),
      .m_axis_tmeta  (m_axis_tmeta),
      .m_axis_tstatus(m_axis_tstatus),
      .m_axis_tl4    (m_axis_tl4),
      .m_axis_tiplen (m_axis_tiplen),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq)
  );

  rpe_tb_rx_driver u_driver (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tsop  (s_axis_tsop),
      .s_axis_teop  (s_axis_teop),
      .s_axis_tcount(s_axis_tcount),
      .s_axis_terr  (s_axis_terr),
      .s_axis_tport (s_axis_tport)
  );

  rpe_tb_tx_monitor u_monitor (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tsop   (m_axis_tsop),
      .m_axis_teop   (m_axis_teop),
      .m_axis_tcount (m_axis_tcount),
      .m_axis_terr   (m_axis_terr),
      .m_axis_tport  (m_axis_tport),
      .m_axis_ttrunc (m_axis_ttrunc),
      .m_axis_tmeta  (m_axis_tmeta),
      .m_axis_tstatus(m_axis_tstatus),
      .m_axis_tl4    (m_axis_tl4),
      .m_axis_tiplen (m_axis_tiplen),
      .advance       (dut.advance),
      .admit         (dut.admit)
  );

  rpe_tb_axil_master u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp)
  );

  rpe_tb_coverage u_coverage (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tsop  (s_axis_tsop),
      .s_axis_teop  (s_axis_teop),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tsop  (m_axis_tsop),
      .m_axis_teop  (m_axis_teop),
      .advance      (dut.advance)
  );

  string test_name;
  string stim_dir;
  string stim_path;
  string lines[$];
  int line_numbers[$];
  tb_expect expects[int][2];
  tb_packet packets[$];
  string packet_label = "";

  longint effect;

  // table command under test, from the X line
  logic [31:0] tbl_write;
  logic [31:0] tbl_read;
  logic [31:0] tbl_tag;
  logic [31:0] tbl_old[16];
  logic [31:0] tbl_new[16];
  bit tbl_given = 0;

  // register port handshakes, for the table command timing
  bit handshake_log = 0;
  longint aw_cycles[$];
  longint w_cycles[$];
  longint ar_cycles[$];

  always @(posedge clk) begin
    if (handshake_log) begin
      if (s_axil_awvalid && s_axil_awready) aw_cycles.push_back(cycle);
      if (s_axil_wvalid && s_axil_wready) w_cycles.push_back(cycle);
      if (s_axil_arvalid && s_axil_arready) ar_cycles.push_back(cycle);
    end
  end

  // reset tracking
  int reset_cycles;
  int run_cycles;
  int reset_asked = 0;
  longint reset_end_cycle = -1;

  // reset and ready checks, from the second cycle of each reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        if (s_axis_tready) fail("s_axis_tready high in reset");
        if (m_axis_tvalid) fail("m_axis_tvalid high in reset");
        if (s_axil_awready || s_axil_wready || s_axil_arready)
          fail("register port ready high in reset");
        if (s_axil_bvalid || s_axil_rvalid) fail("register response valid in reset");
        if (irq) fail("irq high in reset");
      end
      reset_cycles <= reset_cycles + 1;
      run_cycles <= 0;
    end else begin
      if (run_cycles > 0 && !s_axis_tready) fail("s_axis_tready low out of reset");
      if (reset_cycles > 0 && reset_asked > 0) begin
        if (reset_cycles != reset_asked)
          fail($sformatf("rst_n sampled low at %0d edges, %0d asked", reset_cycles, reset_asked));
        reset_asked <= 0;
      end
      reset_cycles <= 0;
      run_cycles <= run_cycles + 1;
    end
  end

  // admissions and irq, for a write placed against a report cycle
  longint admit_total = 0;
  longint admit_last_cycle = -1;
  longint admit_run_start = -1;
  bit irq_trace[longint];
  bit irq_trace_enable = 0;

  always @(posedge clk) begin
    if (rst_n && dut.admit != 0) begin
      if (admit_last_cycle != cycle - 1) admit_run_start <= cycle;
      admit_total <= admit_total + 1;
      admit_last_cycle <= cycle;
    end
    if (irq_trace_enable) irq_trace[cycle] = irq;
  end

  // Every start beat is admitted whole in one cycle. A dropped start cannot be told from the
  // ports, so the check stops for the rest of the run once a drop is possible.
  logic [SEGMENTS-1:0] start_beats[$];
  bit start_check = 1;
  bit full_beat_cov[6];

  always @(posedge clk) begin
    if (!rst_n) begin
      start_beats.delete();
    end else begin
      if (tolerate_drops || dropped_expected != 0) start_check = 0;
      if (s_axis_tvalid && s_axis_tready && s_axis_tsop != 0) start_beats.push_back(s_axis_tsop);
      if (dut.admit != 0 && start_check) begin
        if (start_beats.size() == 0) fail($sformatf("admit %b without a start beat", dut.admit));
        else if (dut.admit != start_beats[0])
          fail($sformatf("admit %b for the start beat %b", dut.admit, start_beats[0]));
        if (start_beats.size() != 0) void'(start_beats.pop_front());
      end
      if (cov_enable && dut.admit == '1) begin
        longint latest = -1;
        foreach (commit_cycles[i]) if (commit_cycles[i] <= cycle) latest = commit_cycles[i];
        if (latest >= 0 && cycle - latest <= 5) full_beat_cov[cycle-latest] = 1;
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > WATCHDOG_CYCLES)
      finish($sformatf("watchdog, no progress for %0d cycles", WATCHDOG_CYCLES));
    if (cycle > CYCLE_CAP) finish($sformatf("watchdog, cycle cap %0d reached", CYCLE_CAP));
  end

  function automatic void finish(string reason);
    if (reason != "") fail(reason);
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
      // +finish leaves through $finish, so that a coverage build writes its data
      if ($test$plusargs("finish")) $finish(0);
      else rpe_tb_exit(0);
    end else begin
      $display("TEST %s FAIL %s", test_name, first_error);
      rpe_tb_exit(1);
    end
  endfunction

  // stimulus file
  function automatic bit open_stim(string names[$]);
    int fd;
    foreach (names[i]) begin
      stim_path = {stim_dir, "/", names[i], ".stim"};
      fd = $fopen(stim_path, "r");
      if (fd != 0) begin
        string line;
        int number = 0;
        while ($fgets(line, fd) > 0) begin
          number++;
          lines.push_back(line);
          line_numbers.push_back(number);
        end
        $fclose(fd);
        $display("stimulus %s, %0d lines", stim_path, lines.size());
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit parse_expects();
    string fields[$];
    foreach (lines[i]) begin
      split(lines[i], fields);
      if (fields.size() == 0 || fields[0] != "E") continue;
      if (fields.size() != 8 || !is_decimal(fields[1]) || !is_decimal(fields[2]) ||
          (fields[3] != "0" && fields[3] != "1") || !is_hex(fields[6]) || fields[6].len() != 1 ||
          !is_iplen(fields[7])) begin
        fail($sformatf("parse error, %s line %0d", stim_path, line_numbers[i]));
        return 0;
      end else begin
        tb_expect item = new();
        logic [MD_BITS-1:0] value;
        int id = fields[1].atoi();
        item.out_len = fields[2].atoi();
        item.trunc = fields[3] == "1";
        if (!hex_vector(fields[4], MD_BITS, value)) begin
          fail($sformatf("parse error in metadata, %s line %0d", stim_path, line_numbers[i]));
          return 0;
        end
        item.md = value;
        if (!hex_vector(fields[5], STATUS_BITS, value)) begin
          fail($sformatf("parse error in status, %s line %0d", stim_path, line_numbers[i]));
          return 0;
        end
        item.status = value[STATUS_BITS-1:0];
        item.l4 = fields[6].atohex();
        item.iplen = fields[7].atoi();
        expects[id][item.status[ST_EPOCH]] = item;
      end
    end
    foreach (lines[i]) begin
      split(lines[i], fields);
      if (fields.size() == 0 || fields[0] != "C") continue;
      if (!parse_cut(fields)) begin
        fail($sformatf("parse error, %s line %0d", stim_path, line_numbers[i]));
        return 0;
      end
    end
    foreach (lines[i]) begin
      split(lines[i], fields);
      if (fields.size() == 0 || fields[0] != "N") continue;
      if (!parse_walk(fields)) begin
        fail($sformatf("parse error, %s line %0d", stim_path, line_numbers[i]));
        return 0;
      end
    end
    return 1;
  endfunction

  // ip length result, one digit 0 to 3
  function automatic bit is_iplen(string text);
    return text.len() == 1 && text[0] >= "0" && text[0] <= "3";
  endfunction

  // C <id> <epoch> <cut> <metadata> <status> <l4> <ip length>
  function automatic bit parse_cut(string fields[$]);
    tb_expect item = new();
    logic [MD_BITS-1:0] value;
    int id;
    int epoch;
    if (fields.size() != 8 || !is_decimal(fields[1]) || !is_decimal(fields[2]) ||
        !is_decimal(fields[3]) || !is_hex(fields[6]) || fields[6].len() != 1 ||
        !is_iplen(fields[7]))
      return 0;
    id = fields[1].atoi();
    epoch = fields[2].atoi();
    if (epoch > 1 || !expects.exists(id) || expects[id][epoch] == null) return 0;
    if (!hex_vector(fields[4], MD_BITS, value)) return 0;
    item.md = value;
    if (!hex_vector(fields[5], STATUS_BITS, value)) return 0;
    item.status = value[STATUS_BITS-1:0];
    item.l4 = fields[6].atohex();
    item.iplen = fields[7].atoi();
    item.out_len = fields[3].atoi();
    item.trunc = 1;
    expects[id][epoch].cut[item.out_len] = item;
    return 1;
  endfunction

  // N <id> <epoch> <cut> <exception> <node,node,...|-> <ip4 bad> <l4> <ip length>
  function automatic bit parse_walk(string fields[$]);
    tb_walk walk = new();
    int id;
    int epoch;
    string text;
    int start = 0;
    if (fields.size() != 9 || !is_decimal(fields[1]) || !is_decimal(fields[2]) ||
        !is_decimal(fields[3]) || !is_hex(fields[4]) || (fields[6] != "0" && fields[6] != "1") ||
        !is_hex(fields[7]) || fields[7].len() != 1 || !is_iplen(fields[8]))
      return 0;
    id = fields[1].atoi();
    epoch = fields[2].atoi();
    if (epoch > 1 || !expects.exists(id) || expects[id][epoch] == null) return 0;
    walk.exc = fields[4].atohex();
    walk.ip4_bad = fields[6] == "1";
    walk.l4 = fields[7].atohex();
    walk.iplen = fields[8].atoi();
    if (walk.exc >= EXC_COUNTERS) return 0;
    text = fields[5];
    if (text != "-") begin
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          string item = text.substr(start, i - 1);
          if (!is_hex(item) || item.atohex() >= NODE_COUNTERS) return 0;
          walk.nodes.push_back(item.atohex());
          start = i + 1;
        end
      end
    end
    expects[id][epoch].walk[fields[3].atoi()] = walk;
    return 1;
  endfunction

  // register access
  task automatic reg_write(logic [11:0] address, logic [31:0] data, int expect_resp,
                           output longint effect_cycle);
    logic [1:0] resp;
    u_axil.write(address, data, resp, effect_cycle);
    if (expect_resp >= 0 && resp != 2'(expect_resp))
      fail($sformatf("write %03h <= %08h responded %0d, expected %0d", address, data, resp,
                     expect_resp));
  endtask

  task automatic reg_read(logic [11:0] address, output logic [31:0] data, input int expect_resp);
    logic [1:0] resp;
    longint accept_cycle;
    u_axil.read(address, data, resp, accept_cycle);
    if (expect_resp >= 0 && resp != 2'(expect_resp))
      fail($sformatf("read %03h responded %0d, expected %0d", address, resp, expect_resp));
  endtask

  // low word first, because that read latches the high word
  task automatic check_counter(string name, logic [11:0] address, longint expected_value,
                               inout int mismatches);
    logic [31:0] low;
    logic [31:0] high;
    longint value;
    reg_read(address, low, RESP_OKAY);
    reg_read(address + 12'h4, high, RESP_OKAY);
    value = {16'(high), low};
    if (value != (expected_value & 48'hffff_ffff_ffff) || high[31:16] != 0) begin
      mismatches++;
      $display("statistics: %s reads %0d (high word %08h), expected %0d", name, value, high,
               expected_value);
    end
  endtask

  task automatic check_counter_range(string name, logic [11:0] address, longint least,
                                     longint most, inout int mismatches);
    logic [31:0] low;
    logic [31:0] high;
    longint value;
    reg_read(address, low, RESP_OKAY);
    reg_read(address + 12'h4, high, RESP_OKAY);
    value = {16'(high), low};
    if (value < least || value > most || high[31:16] != 0) begin
      mismatches++;
      $display("statistics: %s reads %0d (high word %08h), expected %0d to %0d", name, value,
               high, least, most);
    end
  endtask

  task automatic check_statistics();
    int mismatches = 0;
    longint exc_total = 0;
    foreach (stat_exc[c]) exc_total += stat_exc[c];
    $display({"statistics expected: in %0d out %0d exceptions %0d, ip4 bad %0d l4 bad %0d ",
              "unverified %0d resumed %0d ip length bad %0d"}, stat_pkt_in, stat_pkt_out,
             exc_total, stat_ip4_bad, stat_l4_bad, stat_l4_unverified, stat_resumed,
             stat_ip_length_bad);
    check_counter("PKT_IN", REG_STATS_PKT_IN, stat_pkt_in, mismatches);
    check_counter("PKT_OUT", REG_STATS_PKT_OUT, stat_pkt_out, mismatches);
    check_counter("IP4_BAD", REG_STATS_IP4_BAD, stat_ip4_bad, mismatches);
    check_counter("L4_BAD", REG_STATS_L4_BAD, stat_l4_bad, mismatches);
    check_counter("L4_UNVERIFIED", REG_STATS_L4_UNVERIFIED, stat_l4_unverified, mismatches);
    check_counter("IP_LENGTH_BAD", REG_STATS_IP_LENGTH_BAD, stat_ip_length_bad, mismatches);
    if (pass_used) check_counter("RESUMED", REG_STATS_RESUMED, stat_resumed, mismatches);
    foreach (stat_exc[c])
      check_counter($sformatf("EXC[%0d]", c), REG_STATS_EXC + 12'(8 * c), stat_exc[c],
                    mismatches);
    foreach (stat_node[n])
      check_counter($sformatf("NODE[%0d]", n), REG_STATS_NODE + 12'(8 * n), stat_node[n],
                    mismatches);
    if (mismatches != 0) fail($sformatf("statistics: %0d counters differ", mismatches));
    else $display("statistics: every counter matches");
  endtask

  // waits
  task automatic wait_sent();
    while (u_driver.busy()) @(posedge clk);
  endtask

  task automatic wait_done();
    wait_sent();
    while (u_monitor.busy()) @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      note_progress();
    end
  endtask

  task automatic wait_epoch_idle();
    logic [31:0] epoch;
    for (int i = 0; i < 5000; i++) begin
      reg_read(REG_EPOCH, epoch, RESP_OKAY);
      if (epoch[2:1] == 2'b00) return;
    end
    fail("EPOCH stayed busy");
  endtask

  // rst_n falls after a rising edge, so that it is sampled low at exactly count edges. A reset
  // asked for before rst_n has risen, at the start of a test, lengthens the reset under way.
  task automatic do_reset(int count);
    if (!clk) @(posedge clk);
    reset_asked = rst_n ? count : 0;
    rst_n <= 1'b0;
    @(negedge clk);
    rx_queue.delete();
    expected.delete();
    commit_cycles.delete();
    pass_cycles.delete();
    pass_values.delete();
    repeat (count) @(posedge clk);
    rst_n <= 1'b1;
    reset_end_cycle = cycle + 1;
    note_progress();
  endtask

  // the next admission's report cycle r is two unstalled cycles before its output,
  // and the write is placed at r - offset. every cycle must advance, so no backpressure is allowed
  task automatic timed_write(logic [11:0] address, logic [31:0] data, int expect_resp, int offset,
                             string trace, string where);
    longint seen = admit_total;
    longint target;
    longint effect_cycle;
    logic [1:0] resp;
    int waited = 0;

    while (admit_total == seen) begin
      @(negedge clk);
      note_progress();
      if (++waited > 20000) begin
        fail($sformatf("no admission for the timed write (%s)", where));
        return;
      end
    end
    target = admit_last_cycle + mode_latency(predict_pass(admit_last_cycle)) - 2 - offset;
    irq_trace.delete();
    irq_trace_enable = 1;
    while (cycle < target - 1) begin
      @(negedge clk);
      note_progress();
    end
    if (cycle != target - 1) fail($sformatf("timed write for cycle %0d starts late (%s)", target, where));

    u_axil.fast = 1;
    u_axil.write_request(address, data, effect_cycle);
    u_axil.write_response(address, data, effect_cycle, resp);
    u_axil.fast = 0;
    if (effect_cycle != target)
      fail($sformatf("timed write took effect in cycle %0d, wanted %0d (%s)", effect_cycle, target,
                     where));
    if (resp != 2'(expect_resp))
      fail($sformatf("timed write %03h <= %08h responded %0d (%s)", address, data, resp, where));

    while (cycle < target + 6) begin
      @(negedge clk);
      note_progress();
    end
    irq_trace_enable = 0;
    for (int k = 0; k < trace.len(); k++) begin
      longint when = target - 3 + k;
      if (!irq_trace.exists(when) || irq_trace[when] != (trace[k] == "1")) begin
        fail($sformatf("irq in cycle %0d, %0d from the write, is %b, expected %s (%s)", when, k - 3,
                       irq_trace.exists(when) ? irq_trace[when] : 1'bx, trace.substr(k, k), where));
        break;
      end
    end
  endtask

  // a PASS_CTRL write and a PASS_STATUS read, both accepted in the first cycle after the last
  // transmit beat, which is the first cycle of an empty block while no beat is received
  task automatic empty_write(logic [31:0] data, string where);
    longint last_beat;
    longint effect_cycle;
    longint accept_cycle;
    logic [31:0] status;
    logic [1:0] write_resp;
    logic [1:0] read_resp;

    wait_sent();
    if (!u_monitor.busy()) begin
      fail($sformatf("no packet in flight before the PASS_CTRL write (%s)", where));
      return;
    end
    do begin
      @(negedge clk);
      note_progress();
    end while (u_monitor.busy());
    last_beat = last_out_cycle;

    u_axil.fast = 1;
    fork
      begin
        u_axil.write_request(REG_PASS_CTRL, data, effect_cycle, 1);
        u_axil.write_response(REG_PASS_CTRL, data, effect_cycle, write_resp);
      end
      begin
        u_axil.read_request(REG_PASS_STATUS, accept_cycle, 1);
        u_axil.read_response(status, read_resp);
      end
    join
    u_axil.fast = 0;

    $display("PASS_CTRL %0h written in cycle %0d, last transmit beat in cycle %0d", data,
             effect_cycle, last_beat);
    $display("admissions in every cycle from %0d to %0d", admit_run_start, admit_last_cycle);
    if (effect_cycle != last_beat + 1 || accept_cycle != last_beat + 1)
      fail($sformatf("PASS_CTRL write in cycle %0d and PASS_STATUS read in cycle %0d, not %0d (%s)",
                     effect_cycle, accept_cycle, last_beat + 1, where));
    if (read_resp != RESP_OKAY || !status[0])
      fail($sformatf("PASS_STATUS %08h responded %0d in the cycle after the last beat (%s)", status,
                     read_resp, where));
    if (write_resp != RESP_OKAY)
      fail($sformatf("PASS_CTRL write responded %0d in the cycle after the last beat (%s)",
                     write_resp, where));
  endtask

  // commands
  task automatic run_line(int index, output bit ok);
    string fields[$];
    string where = $sformatf("%s line %0d", stim_path, line_numbers[index]);
    bit after_reset = (cycle + 1 == reset_end_cycle);
    ok = 1;
    split(lines[index], fields);
    if (fields.size() == 0 || fields[0][0] == "#") return;

    case (fields[0])
      "M": begin
        int value;
        if (fields.size() != 3 || !is_decimal(fields[2])) begin
          ok = 0;
          return;
        end
        value = fields[2].atoi();
        case (fields[1])
          "seed": reseed_all(longint'(value));
          "idle_pct": idle_pct = value;
          "bp_pct": bp_pct = value;
          "bp_mode": bp_mode = value;
          "rate_gbps": rate_gbps = value;
          "count_alias": count_alias_pct = value;
          default: ok = 0;
        endcase
      end

      "W": begin
        longint effect_cycle;
        int expect_resp;
        if (fields.size() != 4 || !is_hex(fields[1]) || !is_hex(fields[2]) ||
            (fields[3] != "x" && !is_hex(fields[3]))) begin
          ok = 0;
          return;
        end
        expect_resp = (fields[3] == "x") ? -1 : fields[3].atohex();
        u_axil.fast = after_reset;
        reg_write(12'(fields[1].atohex()), 32'(fields[2].atohex()), expect_resp, effect_cycle);
        u_axil.fast = 0;
        if (after_reset && effect_cycle > reset_end_cycle + 1)
          fail($sformatf("write after reset accepted in cycle %0d, reset ended in cycle %0d",
                         effect_cycle, reset_end_cycle));
        // a clear is only issued on an idle link, so every counted event is older
        if (12'(fields[1].atohex()) == REG_STATS_CTRL && fields[2].atohex() % 2 == 1)
          stats_clear();
      end

      "U": begin
        logic [31:0] data;
        logic [31:0] value;
        logic [31:0] mask;
        int limit;
        int polls = 0;
        bit matched = 0;
        if (fields.size() != 5 || !is_hex(fields[1]) || !is_hex(fields[2]) ||
            !is_hex(fields[3]) || !is_decimal(fields[4])) begin
          ok = 0;
          return;
        end
        value = 32'(fields[2].atohex());
        mask = 32'(fields[3].atohex());
        limit = fields[4].atoi();
        for (int i = 0; i < limit && !matched; i++) begin
          logic [1:0] resp;
          longint accept_cycle;
          u_axil.read(12'(fields[1].atohex()), data, resp, accept_cycle);
          if (resp != RESP_OKAY) begin
            fail($sformatf("read %s responded %0d while polling (%s)", fields[1], resp, where));
            break;
          end
          polls++;
          matched = (data & mask) == value;
        end
        if (!matched)
          fail($sformatf("read %s gave %08h after %0d polls, expected %08h under mask %08h (%s)",
                         fields[1], data, polls, value, mask, where));
      end

      "I": begin
        if (fields.size() != 2 || (fields[1] != "0" && fields[1] != "1")) begin
          ok = 0;
          return;
        end
        if (irq !== (fields[1] == "1"))
          fail($sformatf("irq is %b, expected %s (%s)", irq, fields[1], where));
      end

      "K": begin
        wait_done();
        wait_cycles(8);
        check_statistics();
      end

      "R": begin
        logic [31:0] data;
        logic [31:0] value;
        logic [31:0] mask;
        logic [ 1:0] resp;
        longint accept_cycle;
        if (fields.size() != 5 || !is_hex(fields[1]) || !is_hex(fields[2]) ||
            !is_hex(fields[3]) || (fields[4] != "x" && !is_hex(fields[4]))) begin
          ok = 0;
          return;
        end
        value = 32'(fields[2].atohex());
        mask = 32'(fields[3].atohex());
        u_axil.fast = after_reset;
        u_axil.read(12'(fields[1].atohex()), data, resp, accept_cycle);
        u_axil.fast = 0;
        if (after_reset && accept_cycle > reset_end_cycle + 1)
          fail($sformatf("read after reset accepted in cycle %0d, reset ended in cycle %0d",
                         accept_cycle, reset_end_cycle));
        if ((data & mask) != value)
          fail($sformatf("read %s gave %08h, expected %08h under mask %08h (%s)", fields[1], data,
                         value, mask, where));
        if (fields[4] != "x" && resp != 2'(fields[4].atohex()))
          fail($sformatf("read %s responded %0d, expected %s (%s)", fields[1], resp, fields[4],
                         where));
      end

      "P": begin
        tb_packet packet = new();
        string hold_text;
        int at = -1;
        if (fields.size() != 7) begin
          ok = 0;
          return;
        end
        hold_text = fields[5];
        for (int k = 0; k < hold_text.len(); k++) if (hold_text[k] == "@") at = k;
        if (at > 0) begin
          packet.hold_beat = hold_text.substr(at + 1, hold_text.len() - 1).atoi();
          hold_text = hold_text.substr(0, at - 1);
          // beat 0 holds after every beat of the packet
          if (!is_decimal(fields[5].substr(at + 1, fields[5].len() - 1))) ok = 0;
        end
        if (!ok || !is_decimal(fields[1]) || !is_hex(fields[2]) ||
            !(is_decimal(fields[3]) || fields[3] == "o") || !is_decimal(hold_text)) begin
          ok = 0;
          return;
        end
        packet.id = fields[1].atoi();
        packet.port = fields[2].atohex();
        packet.err = fields[3] == "1";
        packet.open_end = fields[3] == "o";
        if (fields[4] == "a") packet.seg = -1;
        else if (is_decimal(fields[4]) && fields[4].len() == 1 && fields[4].atoi() < SEGMENTS)
          packet.seg = fields[4].atoi();
        else ok = 0;
        packet.hold = hold_text.atoi();
        if (!ok || !hex_bytes(fields[6], packet.data) || packet.data.size() == 0) begin
          ok = 0;
          return;
        end
        if (expects.exists(packet.id)) packet.variant = expects[packet.id];
        packet.label = packet_label;
        if (!packet.open_end) packets.push_back(packet);
        rx_queue.push_back(packet);
      end

      "L": begin
        if (fields.size() < 2) begin
          ok = 0;
          return;
        end
        packet_label = fields[1];
        for (int k = 2; k < fields.size(); k++) packet_label = {packet_label, " ", fields[k]};
      end

      "B": begin
        tb_packet beat = new();
        if (fields.size() != 1) begin
          ok = 0;
          return;
        end
        beat.stray = 1;
        rx_queue.push_back(beat);
      end

      "T": begin
        int offset;
        string text;
        if (fields.size() != 6 || !is_hex(fields[1]) || !is_hex(fields[2]) || !is_hex(fields[3])) begin
          ok = 0;
          return;
        end
        text = fields[4];
        if (text.len() > 1 && text[0] == "-") text = text.substr(1, text.len() - 1);
        if (!is_decimal(text)) begin
          ok = 0;
          return;
        end
        offset = (fields[4][0] == "-") ? -text.atoi() : text.atoi();
        for (int k = 0; k < fields[5].len(); k++)
          if (fields[5][k] != "0" && fields[5][k] != "1") begin
            ok = 0;
            return;
          end
        timed_write(12'(fields[1].atohex()), 32'(fields[2].atohex()), fields[3].atohex(), offset,
                    fields[5], where);
      end

      "X": begin
        if (fields.size() != 36) begin
          ok = 0;
          return;
        end
        for (int k = 1; k < 36; k++)
          if (!is_hex(fields[k])) begin
            ok = 0;
            return;
          end
        tbl_write = 32'(fields[1].atohex());
        tbl_read = 32'(fields[2].atohex());
        tbl_tag = 32'(fields[3].atohex());
        for (int w = 0; w < 16; w++) begin
          tbl_old[w] = 32'(fields[4+w].atohex());
          tbl_new[w] = 32'(fields[20+w].atohex());
        end
        tbl_given = 1;
      end

      "E", "N", "C": ;

      "V": u_coverage.note_features(fields);

      "H": u_coverage.note_hash(fields);

      "S": begin
        if (fields.size() != 2 || !is_decimal(fields[1])) begin
          ok = 0;
          return;
        end
        wait_sent();
        wait_cycles(fields[1].atoi());
      end

      "D": wait_done();

      "J": begin
        if (fields.size() != 2 || !is_decimal(fields[1])) begin
          ok = 0;
          return;
        end
        wait_cycles(fields[1].atoi());
      end

      "Y": begin
        if (fields.size() != 2) begin
          ok = 0;
          return;
        end
        wait_done();
        rate_phase(fields[1]);
      end

      "Q": begin
        if (fields.size() != 2 || !is_hex(fields[1])) begin
          ok = 0;
          return;
        end
        empty_write(32'(fields[1].atohex()), where);
      end

      "Z": begin
        if (fields.size() != 2 || !is_decimal(fields[1])) begin
          ok = 0;
          return;
        end
        if (fields[1].atoi() > 0) do_reset(fields[1].atoi());
      end

      default: ok = 0;
    endcase
  endtask

  task automatic run_stim();
    for (int i = 0; i < lines.size(); i++) begin
      bit ok;
      run_line(i, ok);
      if (!ok) begin
        finish($sformatf("parse error, %s line %0d", stim_path, line_numbers[i]));
      end
      note_progress();
    end
  endtask

  // directed tests
  function automatic bit usable(tb_packet packet, int epoch);
    tb_expect item = packet.variant[epoch];
    if (item == null || item.trunc || item.out_len != packet.data.size()) return 0;
    if (item.status[24] || packet.hold != 0) return 0;
    return 1;
  endfunction

  // queue copies of the pool until they fill the given number of beats
  function automatic void copy_pool(ref tb_packet pool[$], input int beats, input int first);
    int segments = 0;
    for (int i = 0; segments < SEGMENTS * beats; i++) begin
      tb_packet packet = pool[(first+i)%pool.size()].copy();
      packet.seg = -1;
      packet.hold = 0;
      segments += (packet.data.size() + SEG_BYTES - 1) / SEG_BYTES;
      rx_queue.push_back(packet);
    end
  endfunction

  function automatic int active_epoch();
    return predict_epoch(cycle + 1000);
  endfunction

  task automatic directed_commit_offsets();
    tb_packet pool[$];
    longint effect_cycle;
    foreach (packets[i]) if (usable(packets[i], 0) && usable(packets[i], 1)) pool.push_back(packets[i]);
    if (pool.size() == 0) begin
      fail("no packet of the stimulus has an expectation for both epochs");
      return;
    end
    idle_pct = 0;
    bp_pct = 0;
    bp_mode = 0;
    rate_gbps = 0;
    cov_enable = 1;
    for (int trial = 0; trial < 24; trial++) begin
      wait_done();
      wait_epoch_idle();
      copy_pool(pool, 200, trial * 7);
      wait_cycles(90);
      u_axil.fast = 1;
      if (trial < 4) begin
        wait_cycles(trial);
        reg_write(REG_COMMIT, 1, RESP_OKAY, effect_cycle);
      end else begin
        fork
          begin
            wait_cycles(trial - 4);
            force_tready_low = 1;
            wait_cycles(1 + trial % 3);
            force_tready_low = 0;
          end
          begin
            wait_cycles(6);
            reg_write(REG_COMMIT, 1, RESP_OKAY, effect_cycle);
          end
        join
      end
      u_axil.fast = 0;
    end
    wait_done();
    cov_enable = 0;
    for (int k = 0; k < 6; k++)
      for (int frozen = 0; frozen < 2; frozen++)
        if (!commit_cov[k][frozen])
          fail($sformatf("no admission at commit offset %0d with freeze %0d", k, frozen));
    $display("commit offsets covered, admissions at c to c+5 with and without a freeze");
    begin
      string offsets = "";
      for (int k = 0; k < 6; k++) if (full_beat_cov[k]) offsets = {offsets, $sformatf(" %0d", k)};
      $display("start beats of %0d packets admitted at commit offsets:%s", SEGMENTS, offsets);
      // the first admission under the new epoch and the last under the old one
      if (SEGMENTS > 2 && !(full_beat_cov[COMMIT_DELAY-1] && full_beat_cov[COMMIT_DELAY]))
        fail($sformatf("no start beat of %0d packets admitted at commit offsets %0d and %0d",
                       SEGMENTS, COMMIT_DELAY - 1, COMMIT_DELAY));
    end
  endtask

  task automatic directed_drain();
    tb_packet pool[$];
    logic [31:0] tag;
    logic [31:0] data;
    bit covered[3][2][6];
    foreach (packets[i]) if (usable(packets[i], 0) && usable(packets[i], 1)) pool.push_back(packets[i]);
    if (pool.size() == 0) begin
      fail("no packet of the stimulus has an expectation for both epochs");
      return;
    end
    idle_pct = 0;
    bp_pct = 0;
    bp_mode = 0;
    rate_gbps = 0;
    wait_done();
    wait_epoch_idle();

    // root entry 7 tag, to pick a membership command that changes nothing
    reg_write(REG_TBL_CMD, 32'h1100_0007, RESP_OKAY, effect);
    reg_read(REG_TBL_TAG, tag, RESP_OKAY);

    for (int traffic = 0; traffic < 2; traffic++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int k = 1; k <= 5; k++) begin
          longint c;
          longint x;
          logic [1:0] first_resp;
          logic [1:0] second_resp;
          int old_epoch;
          logic [31:0] command;
          logic [31:0] second_data;
          logic [11:0] second_address;
          bit busy_expected;

          wait_done();
          wait_epoch_idle();
          if (traffic) begin
            copy_pool(pool, 200, k * 5 + kind);
            wait_cycles(90);
          end
          old_epoch = active_epoch();
          command = {tag[old_epoch] ? 4'd4 : 4'd5, 4'd1, 16'd0, 8'd7};
          second_address = (kind == 0) ? REG_TBL_CMD : (kind == 1) ? REG_COMMIT : REG_EPOCH;
          second_data = (kind == 0) ? command : 32'd1;

          u_axil.fast = 1;
          u_axil.write_request(REG_COMMIT, 1, c);
          fork
            begin
              u_axil.write_response(REG_COMMIT, 1, c, first_resp);
            end
            begin
              repeat (k - 1) @(posedge clk);
              if (kind == 2) begin
                u_axil.read_request(REG_EPOCH, x);
                u_axil.read_response(data, second_resp);
              end else begin
                u_axil.write_request(second_address, second_data, x);
                u_axil.write_response(second_address, second_data, x, second_resp);
              end
            end
          join
          u_axil.fast = 0;

          if (first_resp != RESP_OKAY) fail($sformatf("commit before offset %0d refused", k));
          busy_expected = (x - c <= 3) || traffic;
          if (x - c >= 1 && x - c <= 5) covered[kind][traffic][x-c] = 1;
          if (x - c > 5) continue;
          if (kind == 2) begin
            if (data[1] != busy_expected || data[0] != !old_epoch[0])
              fail($sformatf("EPOCH %0h at commit offset %0d, expected drain %0d epoch %0d", data,
                             x - c, busy_expected, !old_epoch[0]));
          end else if (second_resp != (busy_expected ? RESP_SLVERR : RESP_OKAY)) begin
            fail($sformatf("%s at commit offset %0d (%s link) responded %0d",
                           kind == 0 ? "table command" : "commit", x - c,
                           traffic ? "busy" : "idle", second_resp));
          end
          if (traffic) begin
            reg_read(REG_EPOCH, data, RESP_OKAY);
            if (!data[1]) fail($sformatf("drain ended early after a commit under traffic"));
            while (data[1]) reg_read(REG_EPOCH, data, RESP_OKAY);
            if (cycle - c > 3 + LATENCY + 12)
              fail($sformatf("drain lasted %0d cycles without stalls", cycle - c));
          end
        end
      end
    end
    wait_done();
    for (int kind = 0; kind < 3; kind++)
      for (int traffic = 0; traffic < 2; traffic++) begin
        string offsets = "";
        for (int k = 1; k <= 5; k++) if (covered[kind][traffic][k]) offsets = {offsets, $sformatf(" %0d", k)};
        $display("drain %s %s link, offsets reached:%s",
                 kind == 0 ? "table command" : kind == 1 ? "commit" : "EPOCH read",
                 traffic ? "busy" : "idle", offsets);
        for (int k = 2; k <= 5; k++)
          if (!covered[kind][traffic][k])
            fail($sformatf("drain access at commit offset %0d never reached", k));
      end
  endtask

  // table command timing
  localparam logic [11:0] TBL_DATA = 12'h040;
  localparam logic [11:0] DIGEST_CTRL = 12'h0c0;
  localparam logic [11:0] DIGEST_STATUS = 12'h0c4;

  task automatic tbl_stage(input logic [31:0] image[16]);
    for (int w = 0; w < 16; w++) reg_write(TBL_DATA + 12'(4 * w), image[w], RESP_OKAY, effect);
  endtask

  task automatic tbl_digest();
    logic [31:0] data;
    reg_write(DIGEST_CTRL, 1, RESP_OKAY, effect);
    for (int i = 0; i < 5000; i++) begin
      reg_read(DIGEST_STATUS, data, RESP_OKAY);
      if (data[1:0] == 2'b10) return;
    end
    fail("digest never became valid");
  endtask

  // one access of the given kind placed in cycle c + offset of a WRITE with cycle c:
  // 0 a COMMIT, 1 a DIGEST_STATUS read, 2 a READ of the written entry
  task automatic tbl_round(int kind, int offset, ref tb_packet pool[$], output longint seen);
    string names[3] = '{"COMMIT", "DIGEST_STATUS read", "READ command"};
    string where = $sformatf("%s placed at c+%0d", names[kind], offset);
    longint c = -1;
    longint taken = -1;
    longint x = -1;
    longint expected_x;
    logic [1:0] first_resp;
    logic [1:0] second_resp;
    logic [31:0] data;
    int old_epoch;

    wait_done();
    wait_epoch_idle();
    old_epoch = active_epoch();
    tbl_stage(tbl_new);
    if (kind == 1) tbl_digest();
    if (kind == 0) begin
      copy_pool(pool, 200, offset * 7);
      wait_cycles(90);
    end

    aw_cycles.delete();
    w_cycles.delete();
    ar_cycles.delete();
    handshake_log = 1;
    u_axil.fast = 1;
    if (offset == 0) begin
      fork
        begin
          u_axil.write_request(REG_TBL_CMD, tbl_write, c);
          u_axil.write_response(REG_TBL_CMD, tbl_write, c, first_resp);
          taken = cycle;
        end
        u_axil.read(DIGEST_STATUS, data, second_resp, x);
      join
    end else begin
      u_axil.write_request(REG_TBL_CMD, tbl_write, c);
      fork
        begin
          u_axil.write_response(REG_TBL_CMD, tbl_write, c, first_resp);
          taken = cycle;
        end
        begin
          repeat (offset - 1) @(posedge clk);
          case (kind)
            0: u_axil.write(REG_COMMIT, 1, second_resp, x);
            1: u_axil.read(DIGEST_STATUS, data, second_resp, x);
            default: u_axil.write(REG_TBL_CMD, tbl_read, second_resp, x);
          endcase
        end
      join
    end
    u_axil.fast = 0;
    handshake_log = 0;
    seen = x - c;

    // command response from c+3
    if (first_resp != RESP_OKAY) fail($sformatf("WRITE responded %0d (%s)", first_resp, where));
    if (taken != c + 3)
      fail($sformatf("WRITE response taken in c+%0d, expected c+3 (%s)", taken - c, where));

    // acceptance of the second access
    if (kind == 1) expected_x = (offset == 0) ? c : (offset <= 2) ? c + 3 : c + offset;
    else expected_x = (c + offset > taken + 1) ? c + offset : taken + 1;
    if (x != expected_x)
      fail($sformatf("%s accepted in c+%0d, expected c+%0d", where, x - c, expected_x - c));
    if (kind == 1) begin
      if (ar_cycles.size() != 1 || ar_cycles[0] != expected_x)
        fail($sformatf("read handshakes %p, expected one in cycle %0d (%s)", ar_cycles, expected_x,
                       where));
    end else begin
      if (aw_cycles.size() != 2 || w_cycles.size() != 2 || aw_cycles[0] > c || w_cycles[0] > c ||
          aw_cycles[1] != expected_x || w_cycles[1] != expected_x)
        fail($sformatf("address handshakes %p and data handshakes %p, command in %0d, expected the next in %0d (%s)",
                       aw_cycles, w_cycles, c, expected_x, where));
    end

    // responses and values
    if (second_resp != RESP_OKAY) fail($sformatf("%s responded %0d", where, second_resp));
    case (kind)
      0: begin
        wait_done();
        wait_epoch_idle();
        reg_read(REG_EPOCH, data, RESP_OKAY);
        if (data[0] != !old_epoch[0])
          fail($sformatf("EPOCH %0h after the commit, expected epoch %0d (%s)", data, !old_epoch[0],
                         where));
        if (admit_last_cycle < x + COMMIT_DELAY)
          fail($sformatf("no packet admitted under the commit (%s)", where));
        reg_write(REG_COMMIT, 1, RESP_OKAY, effect);
        wait_epoch_idle();
      end
      1: begin
        if (data[1:0] != ((x == c) ? 2'b10 : 2'b00))
          fail($sformatf("DIGEST_STATUS %0h accepted in c+%0d (%s)", data, x - c, where));
      end
      default: begin
        for (int w = 0; w < 16; w++) begin
          reg_read(TBL_DATA + 12'(4 * w), data, RESP_OKAY);
          if (data != tbl_new[w])
            fail($sformatf("TBL_DATA%0d %08h after READ, expected %08h (%s)", w, data, tbl_new[w],
                           where));
        end
        reg_read(REG_TBL_TAG, data, RESP_OKAY);
        if (data[4:0] != tbl_tag[4:0])
          fail($sformatf("TBL_TAG %0h after READ, expected %0h (%s)", data, tbl_tag, where));
      end
    endcase

    // old image back for the next round
    tbl_stage(tbl_old);
    reg_write(REG_TBL_CMD, tbl_write, RESP_OKAY, effect);
  endtask

  task automatic directed_tbl_timing();
    tb_packet pool[$];
    if (!tbl_given) begin
      fail("no table command line in the stimulus");
      return;
    end
    foreach (packets[i]) if (usable(packets[i], 0) && usable(packets[i], 1)) pool.push_back(packets[i]);
    if (pool.size() == 0) begin
      fail("no packet of the stimulus has an expectation for both epochs");
      return;
    end
    idle_pct = 0;
    bp_pct = 0;
    bp_mode = 0;
    rate_gbps = 0;

    // a write cannot share cycle c with the command write, so writes start at c+1
    for (int kind = 0; kind < 3; kind++)
      for (int offset = (kind == 1) ? 0 : 1; offset <= 5; offset++) begin
        longint seen;
        tbl_round(kind, offset, pool, seen);
        $display("table command round: kind %0d placed at c+%0d, accepted at c+%0d", kind, offset,
                 seen);
      end
  endtask

  task automatic directed_overflow();
    tb_packet pool[$];
    logic [31:0] dropped_before;
    logic [31:0] truncated_before;
    logic [31:0] dropped_after;
    logic [31:0] truncated_after;
    int epoch = active_epoch();
    int long_packets = 0;

    foreach (packets[i]) begin
      bit distinct = usable(packets[i], epoch);
      foreach (pool[j]) begin
        if (!distinct) break;
        if (pool[j].port == packets[i].port && pool[j].data.size() == packets[i].data.size()) begin
          bit same = 1;
          for (int b = 0; b < SEG_BYTES && b < pool[j].data.size(); b++)
            if (pool[j].data[b] != packets[i].data[b]) same = 0;
          if (same) distinct = 0;
        end
      end
      if (distinct) begin
        pool.push_back(packets[i]);
        if (packets[i].data.size() > 256) long_packets++;
      end
    end
    if (pool.size() < 8) begin
      fail($sformatf("overflow needs 8 distinct packets, the stimulus has %0d", pool.size()));
      return;
    end

    idle_pct = 0;
    bp_pct = 0;
    bp_mode = 0;
    rate_gbps = 0;
    wait_done();
    reg_read(REG_RX_DROPPED, dropped_before, RESP_OKAY);
    reg_read(REG_RX_TRUNCATED, truncated_before, RESP_OKAY);
    tolerate_drops = 1;
    skipped_packets = 0;
    cut_packets = 0;
    for (int trial = 0; trial < 4; trial++) begin
      wait_done();
      copy_pool(pool, 240, trial * 3);
      // the freeze starts once the first beats can reach the output, in the mode in force
      wait_cycles(60 + mode_latency(predict_pass(cycle)) - LATENCY);
      force_tready_low = 1;
      wait_cycles(70 + trial);
      force_tready_low = 0;
      wait_done();
    end
    tolerate_drops = 0;
    reg_read(REG_RX_DROPPED, dropped_after, RESP_OKAY);
    reg_read(REG_RX_TRUNCATED, truncated_after, RESP_OKAY);
    $display("overflow dropped %0d packets and cut %0d, RX_DROPPED +%0d, RX_TRUNCATED +%0d",
             skipped_packets, cut_packets, dropped_after - dropped_before,
             truncated_after - truncated_before);
    if (skipped_packets == 0) fail("the skid FIFO never overflowed");
    if (long_packets > 0 && cut_packets == 0) fail("no packet was cut by an overflow");
    if (dropped_after - dropped_before != skipped_packets)
      fail($sformatf("RX_DROPPED counted %0d, %0d packets were dropped",
                     dropped_after - dropped_before, skipped_packets));
    if (truncated_after - truncated_before != cut_packets)
      fail($sformatf("RX_TRUNCATED counted %0d, %0d packets were cut",
                     truncated_after - truncated_before, cut_packets));
  endtask

  // a clear under traffic. packets admitted after the clear cycle c are counted and those that
  // left by c are not. the walk report of a packet in flight at c lies between its admission and
  // its output, in a cycle the ports do not show, so its exception and nodes give a range
  task automatic directed_stats_clear();
    tb_packet pool[$];
    longint c;
    int mismatches = 0;
    longint pkt_in = 0;
    longint pkt_out = 0;
    longint ip4_least = 0;
    longint ip4_most = 0;
    longint l4_bad = 0;
    longint l4_unverified = 0;
    longint ip_length_bad = 0;
    longint exc_least[EXC_COUNTERS];
    longint exc_most[EXC_COUNTERS];
    longint node_least[NODE_COUNTERS];
    longint node_most[NODE_COUNTERS];
    int epoch = active_epoch();
    foreach (packets[i]) if (usable(packets[i], epoch)) pool.push_back(packets[i]);
    if (pool.size() == 0) begin
      fail("no packet of the stimulus can be sent again");
      return;
    end

    idle_pct = 0;
    bp_pct = 10;
    bp_mode = 0;
    rate_gbps = 0;
    for (int trial = 0; trial < 4; trial++) begin
      wait_done();
      wait_cycles(16);
      mismatches = 0;
      stat_log.delete();
      stat_log_enable = 1;
      copy_pool(pool, 120, trial * 11);
      wait_cycles(40 + 13 * trial);
      u_axil.fast = 1;
      reg_write(REG_STATS_CTRL, 1, RESP_OKAY, c);
      u_axil.fast = 0;
      wait_done();
      wait_cycles(300);
      stat_log_enable = 0;

      pkt_in = 0;
      pkt_out = 0;
      ip4_least = 0;
      ip4_most = 0;
      l4_bad = 0;
      l4_unverified = 0;
      ip_length_bad = 0;
      foreach (exc_least[i]) begin
        exc_least[i] = 0;
        exc_most[i] = 0;
      end
      foreach (node_least[i]) begin
        node_least[i] = 0;
        node_most[i] = 0;
      end
      foreach (stat_log[i]) begin
        tb_stat_record record = stat_log[i];
        if (record.admit_cycle > c) pkt_in++;
        if (record.out_cycle > c) pkt_out++;
        if (record.end_cycle > c && l4_any(record.l4, L4_BAD)) l4_bad++;
        if (record.end_cycle > c && l4_any(record.l4, L4_UNVERIFIED)) l4_unverified++;
        if (record.end_cycle > c && record.iplen == IPLEN_BAD) ip_length_bad++;
        if (record.out_cycle <= c) continue;
        if (record.admit_cycle > c) begin
          exc_least[record.walk.exc]++;
          foreach (record.walk.nodes[j]) node_least[record.walk.nodes[j]]++;
          if (record.walk.ip4_bad) ip4_least++;
        end
        if (record.walk.ip4_bad) ip4_most++;
        exc_most[record.walk.exc]++;
        foreach (record.walk.nodes[j]) node_most[record.walk.nodes[j]]++;
      end
      $display("clear under traffic in cycle %0d: %0d packets counted, %0d in flight", c, pkt_in,
               pkt_out - pkt_in);
      if (pkt_out == pkt_in) fail("no packet was in flight at the clear");
      check_counter("PKT_IN", REG_STATS_PKT_IN, pkt_in, mismatches);
      check_counter("PKT_OUT", REG_STATS_PKT_OUT, pkt_out, mismatches);
      check_counter_range("IP4_BAD", REG_STATS_IP4_BAD, ip4_least, ip4_most, mismatches);
      check_counter("L4_BAD", REG_STATS_L4_BAD, l4_bad, mismatches);
      check_counter("L4_UNVERIFIED", REG_STATS_L4_UNVERIFIED, l4_unverified, mismatches);
      check_counter("IP_LENGTH_BAD", REG_STATS_IP_LENGTH_BAD, ip_length_bad, mismatches);
      foreach (exc_least[i])
        check_counter_range($sformatf("EXC[%0d]", i), REG_STATS_EXC + 12'(8 * i), exc_least[i],
                            exc_most[i], mismatches);
      foreach (node_least[i])
        check_counter_range($sformatf("NODE[%0d]", i), REG_STATS_NODE + 12'(8 * i),
                            node_least[i], node_most[i], mismatches);
      if (mismatches != 0)
        fail($sformatf("statistics after a clear under traffic: %0d counters differ", mismatches));
    end

    // the end-of-test check then starts from a clear on an idle link
    reg_write(REG_STATS_CTRL, 1, RESP_OKAY, c);
    stats_clear();
    copy_pool(pool, 60, 5);
    wait_done();
  endtask

  // one phase of a rate test, from its first accepted beat to the mark
  int phase_base_in = 0;
  int phase_base_out = 0;

  function automatic void rate_phase(string label);
    longint in_cycles = last_in_cycle - first_in_cycle + 1;
    int count_in = packets_in - phase_base_in;
    int count_out = packets_out - phase_base_out;
    if (first_in_cycle < 0 || count_in == 0) begin
      fail($sformatf("rate phase %s sent no packet", label));
      return;
    end
    $display("throughput %s: %0d packets in %0d cycles = %0.1f Mpps, %0.1f Gb/s offered at 384 MHz",
             label, count_out, in_cycles, count_out * 384.0 / in_cycles,
             bytes_offered * 8 * 0.384 / in_cycles);
    if (count_out != count_in) fail($sformatf("rate phase %s: %0d packets in, %0d out", label, count_in, count_out));
    first_in_cycle = -1;
    bytes_offered = 0;
    phase_base_in = packets_in;
    phase_base_out = packets_out;
  endfunction

  // results
  function automatic void check_port_latency();
    foreach (port_rows[i]) $display("port latency %s:%s", port_rows[i].label, port_rows[i].text());
    $display("port latency of %0d packets, %0d truncated packets left out", port_latency_count,
             port_latency_left_out);
    if (port_latency_count == 0) begin
      fail("no packet measured from its head window");
      return;
    end
    $display("latency from window completion min %0d max %0d cycles", port_latency_min,
             port_latency_max);
    if (port_latency_min != port_latency_max) fail("latency from window completion is not fixed");
    if (port_latency_max > LATENCY_LIMIT) fail("latency from window completion above 56 cycles");
  endfunction

  task automatic check_rate_test();
    logic [31:0] dropped;
    logic [31:0] truncated;
    longint in_cycles = last_in_cycle - first_in_cycle + 1;
    longint span = last_out_cycle - first_in_cycle + 1;
    if (test_name == "pass_throughput") begin
      // figures come from its phases
    end else if (test_name == "throughput") begin
      $display("throughput %0d packets in %0d cycles = %0.1f Mpps at 384 MHz", packets_out,
               in_cycles, packets_out * 384.0 / in_cycles);
      $display("first beat in to last beat out %0d cycles = %0.1f Mpps", span,
               packets_out * 384.0 / span);
    end else begin
      $display("offered %0.1f Gb/s, %0d packets in %0d cycles", bytes_offered * 8 * 0.384 / in_cycles,
               packets_in, in_cycles);
    end
    reg_read(REG_RX_DROPPED, dropped, RESP_OKAY);
    reg_read(REG_RX_TRUNCATED, truncated, RESP_OKAY);
    if (dropped != 0 || dropped_expected != 0 || packets_out != packets_in)
      fail($sformatf("%0d packets dropped (RX_DROPPED %0d)", packets_in - packets_out, dropped));
    if (truncated != 0 || truncated_out != 0)
      fail($sformatf("%0d packets truncated (RX_TRUNCATED %0d)", truncated_out, truncated));
  endtask

  initial begin
    string names[$];
    int seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("stimdir=%s", stim_dir)) stim_dir = "build/tests";
    if ($value$plusargs("seed=%d", seed)) reseed_all(longint'(seed));
    void'($value$plusargs("errors=%d", errors_shown));
    reset_cycles = 0;
    run_cycles = 0;

    case (test_name)
      "commit_offsets": names = '{"commit_offsets", "commit"};
      "drain": names = '{"drain", "commit"};
      "overflow": names = '{"overflow", "random", "five_tuple"};
      "csum_overflow": names = '{"csum_overflow"};
      default: names = '{test_name};
    endcase
    if (test_name == "") finish("no +test given");
    port_latency_on = test_name == "latency_port";
    if (!open_stim(names)) finish($sformatf("no stimulus file for %s in %s", test_name, stim_dir));
    if (!parse_expects()) finish("");

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    reset_end_cycle = cycle + 1;
    run_stim();

    case (test_name)
      "commit_offsets": directed_commit_offsets();
      "drain": directed_drain();
      "tbl_timing": directed_tbl_timing();
      "overflow", "csum_overflow", "pass_gaps": directed_overflow();
      "stats": directed_stats_clear();
      default: ;
    endcase

    wait_done();
    wait_cycles(300);
    if (u_monitor.pending_admissions() != 0)
      fail($sformatf("%0d admissions never left the transmit port", u_monitor.pending_admissions()));
    if (latency_count[0] > 0) begin
      $display("latency min %0d max %0d cycles", latency_min[0], latency_max[0]);
      if (latency_min[0] != latency_max[0]) fail("latency is not fixed");
      if (latency_max[0] > LATENCY_LIMIT) fail("latency above 56 cycles");
    end
    if (latency_count[1] > 0) begin
      $display("latency min %0d max %0d cycles with the second pass", latency_min[1], latency_max[1]);
      if (latency_min[1] != latency_max[1]) fail("latency with the second pass is not fixed");
    end
    if (latency_count[0] + latency_count[1] == 0) $display("latency not measured, no packet left");
    if (port_latency_on) check_port_latency();
    if (test_name == "throughput" || test_name == "linerate" || test_name == "pass_throughput")
      check_rate_test();
    check_statistics();
    $display("packets in %0d out %0d, dropped by expectation %0d, truncated %0d", packets_in,
             packets_out, dropped_expected, truncated_out);
    finish("");
  end

endmodule
