module tb_egress;
  import rpe_pkg::*;

  // timing from the package
  localparam int LATENCY_EXPECTED = LATENCY;
  localparam int LANE_DELAY = LATENCY - LAT_EGRESS;
  localparam longint WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  rpe_beat_if beat_if ();
  rpe_lane_out_if lane_0 ();
  rpe_lane_out_if lane_1 ();

  logic                            advance;
  logic                            tvalid;
  logic                            tready = 1'b0;
  logic [              BEAT_W-1:0] tdata;
  logic [            SEGMENTS-1:0] tsop;
  logic [            SEGMENTS-1:0] teop;
  logic [SEGMENTS*SEG_COUNT_W-1:0] tcount;
  logic [            SEGMENTS-1:0] terr;
  logic [     SEGMENTS*PORT_W-1:0] tport;
  logic [            SEGMENTS-1:0] ttrunc;
  logic [       SEGMENTS*MD_W-1:0] tmeta;
  logic [   SEGMENTS*STATUS_W-1:0] tstatus;
  logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] tl4;

  rpe_egress u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .beat_in       (beat_if.sink),
      .lane_0        (lane_0.sink),
      .lane_1        (lane_1.sink),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tdata  (tdata),
      .m_axis_tsop   (tsop),
      .m_axis_teop   (teop),
      .m_axis_tcount (tcount),
      .m_axis_terr   (terr),
      .m_axis_tport  (tport),
      .m_axis_ttrunc (ttrunc),
      .m_axis_tmeta  (tmeta),
      .m_axis_tstatus(tstatus),
      .m_axis_tl4    (tl4)
  );

  int errors = 0;
  string first_error = "";

  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors < 20) $display("[%0d] error: %s", cycle, what);
  endfunction

  // one expected transmit beat
  typedef struct {
    beat_t                             beat;
    logic [SEGMENTS-1:0][MD_W-1:0]     meta;
    logic [SEGMENTS-1:0][STATUS_W-1:0] status;
    longint                            entered;
  } expect_t;

  expect_t   expected               [  $];
  lane_out_t history_0              [128];
  lane_out_t history_1              [128];
  longint    unstalled = 0;
  logic      head_seen = 1'b0;
  int        sent = 0;
  int        received = 0;
  int        valid_percent = 70;
  int        ready_mode = 0;
  logic      waits_for_valid = 1'b0;

  function automatic logic [BEAT_W-1:0] random_data();
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < BEAT_W / 32; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  function automatic logic [MD_W-1:0] random_meta();
    logic [MD_W-1:0] data;
    for (int w = 0; w < MD_W / 32; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  // framing of the beats entered so far, which keeps one packet open at most
  logic packet_open = 1'b0;

  function automatic beat_t random_beat(logic valid);
    beat_t beat;
    beat.valid   = valid;
    beat.data    = random_data();
    beat.sop     = 2'($urandom_range(0, 3));
    beat.eop     = 2'($urandom_range(0, 3));
    beat.count   = 16'($urandom());
    beat.mac_err = 2'($urandom_range(0, 3));
    beat.port    = 8'($urandom());
    beat.trunc   = 2'($urandom_range(0, 3));
    return beat;
  endfunction

  // a beat that enters the delay line keeps the normalised framing
  function automatic beat_t framed_beat(logic valid);
    beat_t beat;
    beat = random_beat(valid);
    if (!valid) return beat;
    for (int s = 0; s < SEGMENTS; s++) begin
      beat.sop[s] = !packet_open && ($urandom_range(0, 2) != 0);
      beat.eop[s] = (packet_open || beat.sop[s]) && ($urandom_range(0, 2) == 0);
      packet_open = (packet_open || beat.sop[s]) && !beat.eop[s];
    end
    return beat;
  endfunction

  // source side: a new beat in every unstalled cycle, junk otherwise
  initial begin
    beat_if.beat = '0;
    lane_0.out   = '0;
    lane_1.out   = '0;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        beat_if.beat = '0;
        lane_0.out   = '0;
        lane_1.out   = '0;
        continue;
      end
      if (advance) begin
        logic      valid;
        beat_t     beat;
        expect_t   entry;
        lane_out_t lanes [SEGMENTS];
        int        slot;
        valid = ($urandom_range(0, 99) < valid_percent);
        beat  = framed_beat(valid);
        for (int s = 0; s < SEGMENTS; s++) begin
          lanes[s].l4 = '0;
          lanes[s].valid = valid && beat.sop[s];
          lanes[s].md = random_meta();
          lanes[s].status = STATUS_W'({$urandom(), $urandom(), $urandom(), $urandom()});
          entry.meta[s] = lanes[s].valid ? lanes[s].md : '0;
          entry.status[s] = lanes[s].valid ? lanes[s].status : '0;
        end
        slot = int'(unstalled % 128);
        history_0[slot] = lanes[0];
        history_1[slot] = lanes[1];
        if (valid) begin
          entry.beat    = beat;
          entry.entered = unstalled;
          expected.push_back(entry);
          sent++;
        end
        beat_if.beat = beat;
      end else begin
        beat_if.beat = random_beat($urandom_range(0, 1) == 1);
      end

      // lanes hand on what entered LANE_DELAY unstalled cycles ago, held while stalled
      if (unstalled >= LANE_DELAY) begin
        lane_0.out = history_0[int'((unstalled-LANE_DELAY)%128)];
        lane_1.out = history_1[int'((unstalled-LANE_DELAY)%128)];
      end else begin
        lane_0.out = '0;
        lane_1.out = '0;
      end

      // receiver
      case (ready_mode)
        0: tready = 1'b1;
        1: tready = ($urandom_range(0, 1) == 1);
        2: tready = ($urandom_range(0, 9) == 0);
        3: tready = ((cycle / 37) % 2 == 0);
        default: tready = ($urandom_range(0, 9) != 0);
      endcase
      if (waits_for_valid && !tvalid) tready = 1'b0;
    end
  end

  // sink side: order, contents and latency of every beat
  // rst_n as sampled by the last edge
  logic rst_n_sampled = 1'b0;
  always @(posedge clk) rst_n_sampled <= rst_n;

  initial begin
    forever begin
      @(posedge clk);
      #2;
      if (!rst_n_sampled && tvalid) fail("tvalid high in reset");
      if (!rst_n) continue;
      if (tvalid) begin
        if (expected.size() == 0) begin
          fail("beat with none expected");
        end else begin
          expect_t head;
          head = expected[0];
          if (!head_seen) begin
            longint passed;
            passed = unstalled + longint'(advance) - (head.entered + 1);
            if (passed != LATENCY_EXPECTED) begin
              fail($sformatf("beat from unstalled cycle %0d shown after %0d", head.entered, passed
                   ));
            end
            head_seen = 1'b1;
          end
          if (tdata !== head.beat.data || tsop !== head.beat.sop || teop !== head.beat.eop
              || tcount !== head.beat.count || terr !== head.beat.mac_err
              || tport !== head.beat.port || ttrunc !== head.beat.trunc) begin
            fail($sformatf("beat from unstalled cycle %0d differs", head.entered));
          end
          if (tmeta !== head.meta || tstatus !== head.status) begin
            fail($sformatf("metadata of beat from unstalled cycle %0d differs", head.entered));
          end
          // every lane part reads none, so no check has a result
          if (tl4 !== '0) begin
            fail($sformatf("L4 result beside beat from unstalled cycle %0d", head.entered));
          end
          if (tready) begin
            void'(expected.pop_front());
            head_seen = 1'b0;
            received++;
          end
        end
      end
      unstalled += longint'(advance);
    end
  end

  task automatic run(int cycles, int mode, int percent);
    ready_mode    = mode;
    valid_percent = percent;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain_out();
    ready_mode = 0;
    repeat (LATENCY_EXPECTED + 8) @(posedge clk);
    valid_percent = 70;
  endtask

  task automatic apply_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    packet_open = 1'b0;
    expected.delete();
    head_seen = 1'b0;
    unstalled = 0;
    @(posedge clk);
    #2;
    if (!advance) fail("advance low in the first cycle after reset");
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd5150 + 32'(seed) - 1));
    apply_reset();
    run(400, 0, 70);
    run(3000, 1, 80);
    run(2000, 2, 100);
    run(2000, 3, 60);
    run(2000, 4, 100);
    waits_for_valid = 1'b1;
    run(2000, 1, 30);
    waits_for_valid = 1'b0;
    valid_percent   = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));

    // reset in mid-traffic: nothing old leaves afterwards
    run(500, 1, 100);
    valid_percent = 0;
    ready_mode = 0;
    apply_reset();
    repeat (2 * LATENCY_EXPECTED) begin
      @(posedge clk);
      #3;
      if (tvalid) fail("stale beat after reset");
    end
    run(2000, 4, 90);
    valid_percent = 0;
    drain_out();
    if (expected.size() != 0) fail($sformatf("%0d beats never left", expected.size()));
    if (received < 5000) fail($sformatf("only %0d beats checked", received));

    if (errors == 0) begin
      $display("TEST tb_egress PASS");
      $finish;
    end else begin
      $display("TEST tb_egress FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST tb_egress FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

endmodule
