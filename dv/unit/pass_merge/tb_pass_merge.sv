module tb_pass_merge;
  timeunit 1ns; timeprecision 1ps;
  import rpe_pkg::*;

  localparam int CHECK_AT = LAT_ASSEMBLE;
  localparam int RANDOM_CYCLES = 20000;
  localparam int MIN_SEEN = 200;

  logic                                clk;
  logic                                rst_n;
  logic                                advance;

  logic                                valid;
  status_t                             walk_status;
  logic                                partial_valid;
  status_t                             partial_status;
  l4_part_t    [       L4_CHECKS-1:0] partial_l4;
  logic        [      IP4_CHECKS-1:0] ip4_take;
  logic        [       L4_CHECKS-1:0] l4_take;
  ip_length_part_t                     partial_ip_length;
  logic                                outer_take;
  ip_length_part_t                     own_ip_length;
  ip_length_part_t                     ip_length;
  logic                                accept;
  status_t                             status;
  ip4_result_e [      IP4_CHECKS-1:0] own_ip4;
  l4_part_t    [       L4_CHECKS-1:0] own_l4;
  ip4_result_e [      IP4_CHECKS-1:0] ip4;
  l4_part_t    [       L4_CHECKS-1:0] l4;

  rpe_pass_merge #(
      .CHECK_AT(CHECK_AT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .valid         (valid),
      .walk_status   (walk_status),
      .partial_valid (partial_valid),
      .partial_status(partial_status),
      .partial_l4    (partial_l4),
      .partial_ip_length(partial_ip_length),
      .ip4_take      (ip4_take),
      .l4_take       (l4_take),
      .outer_take    (outer_take),
      .accept        (accept),
      .status        (status),
      .own_ip4       (own_ip4),
      .own_l4        (own_l4),
      .own_ip_length (own_ip_length),
      .ip4           (ip4),
      .l4            (l4),
      .ip_length     (ip_length)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // first-pass results waiting for the checks of the second pass
  typedef struct {
    logic                         accept;
    logic [IP4_CHECKS-1:0]        ip4_take;
    logic [L4_CHECKS-1:0]         l4_take;
    ip4_result_e [IP4_CHECKS-1:0] ip4;
    l4_part_t [L4_CHECKS-1:0]     l4;
    logic                         outer_take;
    ip_length_part_t              ip_length;
  } pending_t;

  pending_t queue[CHECK_AT];
  int       errors;
  int       cycle;
  int       seen_accept;
  int       seen_dropped;
  int       seen_high_stop;
  int       seen_high_region;
  int       seen_partial_check;
  int       seen_own_check;
  int       seen_partial_outer;
  int       seen_own_outer;

  // status word of the merged walk, written from the status word layout
  function automatic status_t merged_status();
    status_t expected;
    int stop;
    expected = '0;
    if (!(valid && partial_valid && partial_status.resumed)) return expected;
    expected = walk_status;
    expected.win_len = partial_status.win_len;
    expected.trunc = partial_status.trunc;
    expected.mac_err = partial_status.mac_err;
    expected.gap = partial_status.gap;
    expected.full = partial_status.full;
    stop = int'(walk_status.resume_cursor) + int'(walk_status.stop_cursor);
    expected.stop_cursor = CURSOR_W'(stop % 512);
    expected.stop_cursor_hi = (stop >= 512);
    for (int k = 0; k < STATUS_REGIONS; k++) begin
      if (walk_status.region_valid[k] && k >= int'(walk_status.resume_stage)) begin
        int offset;
        offset = int'(walk_status.resume_cursor) + int'(walk_status.region[k].offset);
        expected.region[k].offset = 8'(offset % 256);
        expected.region[k].offset_hi = (offset >= 256);
      end
    end
    return expected;
  endfunction

  function automatic status_t random_status(input logic resumed);
    status_t s;
    for (int i = 0; i < STATUS_W / 32; i++) s[32*i+:32] = $urandom();
    s.resumed = resumed;
    s.resume_stage = STAGE_W'($urandom_range(0, STAGES - 1));
    s.resume_cursor = CURSOR_W'(($urandom_range(0, 3) == 0) ? 256 : $urandom_range(0, 256));
    s.stop_cursor = CURSOR_W'(($urandom_range(0, 3) == 0) ? 256 : $urandom_range(0, 256));
    return s;
  endfunction

  task automatic drive(input logic go);
    valid          = ($urandom_range(0, 7) != 0);
    walk_status    = random_status(1'b1);
    partial_valid  = ($urandom_range(0, 7) != 0);
    partial_status = random_status($urandom_range(0, 4) != 0);
    for (int j = 0; j < L4_CHECKS; j++) begin
      partial_l4[j] = l4_part_t'({$urandom(), $urandom()});
      own_l4[j]     = l4_part_t'({$urandom(), $urandom()});
    end
    for (int i = 0; i < IP4_CHECKS; i++) own_ip4[i] = ip4_result_e'($urandom_range(0, 2));
    ip4_take = IP4_CHECKS'($urandom());
    l4_take  = L4_CHECKS'($urandom());
    partial_ip_length = ip_length_part_t'($urandom());
    own_ip_length = ip_length_part_t'($urandom());
    outer_take = 1'($urandom());
    advance  = go;
  endtask

  // outputs after the edge that took the inputs
  task automatic check_now();
    status_t expected_status;
    ip4_result_e [IP4_CHECKS-1:0] expected_ip4;
    l4_part_t [L4_CHECKS-1:0] expected_l4;
    ip_length_part_t expected_ip_length;
    logic expected_accept;
    pending_t head;
    expected_accept = valid && partial_valid && partial_status.resumed;
    expected_status = merged_status();
    if (accept !== expected_accept || status !== expected_status) begin
      errors++;
      if (errors < 20) begin
        $display("cycle %0d: accept %0b status %h, expected %0b %h", cycle, accept, status,
                 expected_accept, expected_status);
      end
    end

    head = queue[CHECK_AT-1];
    expected_ip4 = '0;
    expected_l4 = '0;
    expected_ip_length = '0;
    if (head.accept) begin
      // the outer ip end of a first-pass node comes from the partial result
      expected_ip_length = head.outer_take ? head.ip_length : own_ip_length;
      for (int i = 0; i < IP4_CHECKS; i++) begin
        expected_ip4[i] = head.ip4_take[i] ? head.ip4[i] : own_ip4[i];
      end
      for (int j = 0; j < L4_CHECKS; j++) begin
        expected_l4[j] = head.l4_take[j] ? head.l4[j] : own_l4[j];
      end
    end
    if (ip4 !== expected_ip4 || l4 !== expected_l4) begin
      errors++;
      if (errors < 20) begin
        $display("cycle %0d: checks ip4 %h l4 %h, expected %h %h", cycle, ip4, l4, expected_ip4,
                 expected_l4);
      end
    end
    if (ip_length !== expected_ip_length) begin
      errors++;
      if (errors < 20) begin
        $display("cycle %0d: ip length %h, expected %h", cycle, ip_length, expected_ip_length);
      end
    end

    if (expected_accept && advance) begin
      seen_accept++;
      if (expected_status.stop_cursor_hi) seen_high_stop++;
      for (int k = 0; k < STATUS_REGIONS; k++) begin
        if (expected_status.region[k].offset_hi) seen_high_region++;
      end
    end
    if (valid && partial_valid && !partial_status.resumed) seen_dropped++;
    if (head.accept) begin
      if (head.ip4_take != '0 || head.l4_take != '0) seen_partial_check++;
      if (~head.ip4_take != '0 || ~head.l4_take != '0) seen_own_check++;
      if (head.outer_take && head.ip_length.pending) seen_partial_outer++;
      if (!head.outer_take && own_ip_length.pending) seen_own_outer++;
    end
  endtask

  task automatic shift_queue();
    if (!advance) return;
    for (int i = CHECK_AT - 1; i > 0; i--) queue[i] = queue[i-1];
    queue[0].accept   = valid && partial_valid && partial_status.resumed;
    queue[0].ip4_take = ip4_take;
    queue[0].l4_take  = l4_take;
    queue[0].ip4      = partial_status.ext.ip4;
    queue[0].l4       = partial_l4;
    queue[0].outer_take = outer_take;
    queue[0].ip_length = partial_ip_length;
  endtask

  task automatic clear_queue();
    for (int i = 0; i < CHECK_AT; i++) begin
      queue[i].accept   = 1'b0;
      queue[i].ip4_take = '0;
      queue[i].l4_take  = '0;
      queue[i].ip4      = '0;
      queue[i].l4       = '0;
      queue[i].outer_take = 1'b0;
      queue[i].ip_length = '0;
    end
  endtask

  // drive at the falling edge, check before the rising edge, then shift the model
  task automatic step(input logic go);
    @(negedge clk);
    cycle++;
    drive(go);
    #1;
    check_now();
    @(posedge clk);
    shift_queue();
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20261222 + 32'(seed) - 1));
    errors = 0;
    cycle = 0;
    seen_accept = 0;
    seen_dropped = 0;
    seen_high_stop = 0;
    seen_high_region = 0;
    seen_partial_check = 0;
    seen_own_check = 0;
    seen_partial_outer = 0;
    seen_own_outer = 0;
    clear_queue();
    drive(1'b1);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int n = 0; n < RANDOM_CYCLES; n++) step($urandom_range(0, 4) != 0);

    // reset in mid-traffic, then traffic from the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    clear_queue();
    #1 rst_n = 1'b1;
    for (int n = 0; n < 2000; n++) step(1'b1);

    $display("accepted %0d, dropped %0d, stop past 511 bit %0d, region bit 8 %0d", seen_accept,
             seen_dropped, seen_high_stop, seen_high_region);
    $display("checks from the partial %0d, from this lane %0d", seen_partial_check,
             seen_own_check);
    $display("outer ip ends from the partial %0d, from this lane %0d", seen_partial_outer,
             seen_own_outer);
    if (seen_accept < MIN_SEEN || seen_dropped < MIN_SEEN || seen_high_stop < MIN_SEEN ||
        seen_high_region < MIN_SEEN || seen_partial_check < MIN_SEEN ||
        seen_own_check < MIN_SEEN || seen_partial_outer < MIN_SEEN ||
        seen_own_outer < MIN_SEEN) begin
      errors++;
      $display("too few of some case");
    end
    if (errors == 0) begin
      $display("TEST pass_merge PASS");
      $finish;
    end else begin
      $display("TEST pass_merge FAIL %0d mismatches", errors);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST pass_merge FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
