module rpe_csum_window
  import rpe_pkg::*;
#(
    parameter int PASS    = 0,
    parameter int KEEP_AT = LAT_TLV,
    parameter int OUT_AT  = LAT_TLV + LAT_ASSEMBLE
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // slot past the last stage
    input logic                          valid,
    input logic         [  WINDOW_W-1:0] window,
    input logic         [ WIN_LEN_W-1:0] win_len,
    input logic                          whole,
    input logic                          gap,
    input logic         [  CURSOR_W-1:0] base,
    input ip4_check_t   [IP4_CHECKS-1:0] ip4_check,
    input l4_check_t    [ L4_CHECKS-1:0] l4_check,
    input outer_check_t                  outer_check,

    // stages at or before the TLV stop point, KEEP_AT cycles after the slot
    input logic [STAGES-1:0] keep,

    output ip4_result_e     [IP4_CHECKS-1:0] ip4,
    output l4_part_t        [ L4_CHECKS-1:0] l4,
    output ip_length_part_t                  ip_length
);

  localparam int SUM_AT = 3;
  localparam int BOUND_W = CURSOR_W + 1;
  localparam int PSEUDO_WORDS = (PASS != 0) ? 4 : 3;
  localparam int IP4_FIRST_WORDS = 12;
  localparam int L4_FIRST_WORDS = 16;
  localparam logic [WIN_LEN_W-1:0] FULL_CAPACITY = WIN_LEN_W'(WINDOW_BYTES);
  localparam logic [WIN_LEN_W-1:0] GAP_CAPACITY = WIN_LEN_W'(SEG_BYTES);

  if ((KEEP_AT <= SUM_AT) || (OUT_AT <= KEEP_AT)) begin : g_timing_check
    $error("rpe_csum_window needs SUM_AT < KEEP_AT < OUT_AT");
  end

  typedef enum logic [1:0] {
    PLAN_NONE       = 2'd0,
    PLAN_UNVERIFIED = 2'd1,
    PLAN_FINISH     = 2'd2,
    PLAN_PENDING    = 2'd3
  } plan_e;

  typedef struct packed {
    logic               active;
    logic [STAGE_W-1:0] stage;
  } ip4_plan_t;

  typedef struct packed {
    plan_e                   plan;
    logic                    realign;
    logic                    to_end;
    logic [IP_END_W-1:0]     range_end;
    logic [SUM_OFFSET_W-1:0] nonzero_from;
    logic [STAGE_W-1:0]      stage;
  } l4_plan_t;

  typedef struct packed {
    ip4_plan_t [IP4_CHECKS-1:0] ip4;
    l4_plan_t [L4_CHECKS-1:0]   l4;
    outer_check_t               outer;
  } plan_t;

  typedef struct packed {
    ip4_result_e [IP4_CHECKS-1:0]       ip4;
    logic [IP4_CHECKS-1:0][STAGE_W-1:0] ip4_stage;
    l4_part_t [L4_CHECKS-1:0]           l4;
    logic [L4_CHECKS-1:0][STAGE_W-1:0]  l4_stage;
    ip_length_part_t                    ip_length;
    logic [STAGE_W-1:0]                 ip_length_stage;
  } staged_t;

  typedef struct packed {
    ip4_result_e [IP4_CHECKS-1:0] ip4;
    l4_part_t [L4_CHECKS-1:0]     l4;
    ip_length_part_t              ip_length;
  } result_t;

  function automatic logic [CSUM_W-1:0] swap_bytes(input logic [CSUM_W-1:0] value,
                                                   input logic swap);
    return swap ? {value[7:0], value[CSUM_W-1:8]} : value;
  endfunction

  function automatic logic counts(input logic [STAGES-1:0] kept, input logic [STAGE_W-1:0] stage);
    logic found;
    found = 1'b0;
    for (int k = 0; k < STAGES; k++) begin
      if (STAGE_W'(k) == stage) begin
        found = kept[k];
      end
    end
    return found;
  endfunction

  ip4_plan_t [IP4_CHECKS-1:0]             ip4_plan;
  l4_plan_t  [ L4_CHECKS-1:0]             l4_plan;
  plan_t                                  plan;
  logic      [IP4_CHECKS-1:0][CSUM_W-1:0] ip4_sum;
  logic      [ L4_CHECKS-1:0][CSUM_W-1:0] l4_sum;
  logic      [ WIN_LEN_W-1:0]             capacity;
  logic      [ WIN_LEN_W-1:0]             packet_end;
  logic      [  CURSOR_W-1:0]             offset;
  logic      [  IP_END_W-1:0]             capacity_end;
  logic      [  IP_END_W-1:0]             window_end;
  logic      [   BOUND_W-1:0]             split;

  // a head gap packet holds only its first segment
  assign capacity     = gap ? GAP_CAPACITY : FULL_CAPACITY;
  assign packet_end   = (win_len < capacity) ? win_len : capacity;

  // packet offsets of the window's capacity and of its packet bytes, and the window offset at
  // which the egress running sum starts (packet byte 256, or 128 for a head gap packet)
  assign offset       = (PASS != 0) ? base : '0;
  assign capacity_end = IP_END_W'(offset) + IP_END_W'(capacity);
  assign window_end   = IP_END_W'(offset) + IP_END_W'(win_len);
  assign split        = BOUND_W'(capacity) - BOUND_W'(offset);

  // header checks
  for (genvar i = 0; i < IP4_CHECKS; i++) begin : g_ip4
    logic [0:0][BOUND_W-1:0] start;
    logic [0:0][BOUND_W-1:0] stop;

    assign start[0] = BOUND_W'(ip4_check[i].start);
    assign stop[0] = BOUND_W'(ip4_check[i].stop);
    assign ip4_plan[i].active = valid && ip4_check[i].valid;
    assign ip4_plan[i].stage = ip4_check[i].stage;

    // no pseudo-header, and odd offsets need no swap to compare with 0xffff
    rpe_csum_range #(
        .RANGES     (1),
        .CONSTANTS  (1),
        .FIRST_WORDS(IP4_FIRST_WORDS),
        .BOUND_W    (BOUND_W)
    ) u_range (
        .clk      (clk),
        .advance  (advance),
        .window   (window),
        .start    (start),
        .stop     (stop),
        .swap     (1'b0),
        .negate   (1'b0),
        .constants('0),
        .sum      (ip4_sum[i])
    );
  end

  // L4 checks
  for (genvar j = 0; j < L4_CHECKS; j++) begin : g_l4
    l4_check_t                                 check;
    logic                                      pseudo;
    logic                                      in_window;
    logic                                      reached;
    logic                                      held;
    logic      [             7:0]              protocol;
    logic      [    IP_END_W-1:0]              first;
    logic      [    IP_END_W-1:0]              length;
    logic      [     BOUND_W-1:0]              address;
    logic      [             1:0][BOUND_W-1:0] start;
    logic      [             1:0][BOUND_W-1:0] stop;
    logic      [             1:0]              swap;
    logic      [             1:0]              negate;
    logic      [PSEUDO_WORDS-1:0][ CSUM_W-1:0] pseudo_words;
    l4_plan_t                                  decided;

    assign check = l4_check[j];

    always_comb begin
      case (check.kind)
        CSUM_TCP:    protocol = 8'd6;
        CSUM_UDP:    protocol = 8'd17;
        CSUM_ICMPV6: protocol = 8'd58;
        default:     protocol = 8'd0;
      endcase
      pseudo = check.ip_valid && (protocol != 8'd0);
      first = IP_END_W'(offset) + IP_END_W'(check.start);
      length = check.range_end - first;
      in_window = check.range_end <= capacity_end;
      reached = window_end >= check.range_end;
      held = check.to_end && (whole || (PASS == 0));
    end

    // range in the window: to the packet end, to its own end, or to the split. a range that
    // starts past the split subtracts the bytes between the two, which the running sum adds
    always_comb begin
      start[0]  = BOUND_W'(check.start);
      swap[0]   = 1'b0;
      negate[0] = 1'b0;
      if (held) begin
        stop[0] = BOUND_W'(packet_end);
      end else if (!check.to_end && in_window) begin
        stop[0] = BOUND_W'(check.range_end - IP_END_W'(offset));
      end else if ((PASS != 0) && (BOUND_W'(check.start) > split)) begin
        start[0]  = split;
        stop[0]   = BOUND_W'(check.start);
        negate[0] = 1'b1;
      end else begin
        stop[0] = split;
      end
    end

    // pseudo-header, the addresses summed from the window like a second range. the parts that
    // are not in window alignment are swapped when the check starts at an odd offset. addresses
    // that lie before the window come summed in packet alignment from the handover
    always_comb begin
      address = BOUND_W'(check.ip_cursor) + (check.ipv6 ? BOUND_W'(8) : BOUND_W'(12));
      start[1] = '0;
      stop[1] = '0;
      swap[1] = check.start[0] ^ check.ip_cursor[0];
      negate[1] = 1'b0;
      pseudo_words = '0;
      if (pseudo) begin
        if ((PASS == 0) || !check.ip_before_base) begin
          start[1] = address;
          stop[1]  = address + (check.ipv6 ? BOUND_W'(32) : BOUND_W'(8));
        end else begin
          pseudo_words[PSEUDO_WORDS-1] = swap_bytes(check.ip_addr_sum, swap[1]);
        end
        pseudo_words[0] = swap_bytes({8'h00, protocol}, check.start[0]);
        pseudo_words[1] = swap_bytes(CSUM_W'(length[IP_END_W-1:CSUM_W]), check.start[0]);
        pseudo_words[2] = swap_bytes(length[CSUM_W-1:0], check.start[0]);
      end
    end

    // outcome that does not depend on the sum, in the order of the result rules
    always_comb begin
      decided         = '0;
      decided.stage   = check.stage;
      decided.realign = offset[0];
      if (!valid || !check.valid) begin
        decided.plan = PLAN_NONE;
      end else if (check.unverified) begin
        decided.plan = PLAN_UNVERIFIED;
      end else if (check.no_sum) begin
        decided.plan = PLAN_NONE;
      end else if (check.to_end) begin
        decided.plan   = whole ? PLAN_FINISH : PLAN_PENDING;
        decided.to_end = !whole;
      end else if (in_window) begin
        decided.plan = (whole && reached) ? PLAN_FINISH : PLAN_UNVERIFIED;
      end else if (whole) begin
        decided.plan = PLAN_UNVERIFIED;
      end else begin
        decided.plan      = PLAN_PENDING;
        decided.range_end = check.range_end;
      end

      // a subtracted range of zero bytes completes to 0xffff when no pseudo-header is added, and
      // the egress then needs the range start to look for a non-zero byte from it
      if (negate[0] && !pseudo) begin
        decided.nonzero_from = SUM_OFFSET_W'(BOUND_W'(check.start) - split);
      end
    end

    assign l4_plan[j] = decided;

    rpe_csum_range #(
        .RANGES     (2),
        .CONSTANTS  (PSEUDO_WORDS),
        .FIRST_WORDS(L4_FIRST_WORDS),
        .BOUND_W    (BOUND_W)
    ) u_range (
        .clk      (clk),
        .advance  (advance),
        .window   (window),
        .start    (start),
        .stop     (stop),
        .swap     (swap),
        .negate   (negate),
        .constants(pseudo_words),
        .sum      (l4_sum[j])
    );
  end

  // plans, with the outer ip end passed on for egress
  always_comb begin
    plan.ip4         = ip4_plan;
    plan.l4          = l4_plan;
    plan.outer       = outer_check;
    plan.outer.valid = valid && outer_check.valid;
    if (!plan.outer.valid) begin
      plan.outer.ip_end = '0;
    end
  end

  // plans wait for the sums
  plan_t [SUM_AT:1] plan_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_q <= '0;
    end else if (advance) begin
      plan_q[1] <= plan;
      for (int k = 2; k <= SUM_AT; k++) begin
        plan_q[k] <= plan_q[k-1];
      end
    end
  end

  // results, with the stage of each check until the stop point is known
  staged_t staged;

  always_comb begin
    staged = '0;
    for (int i = 0; i < IP4_CHECKS; i++) begin
      staged.ip4_stage[i] = plan_q[SUM_AT].ip4[i].stage;
      if (plan_q[SUM_AT].ip4[i].active) begin
        staged.ip4[i] = (ip4_sum[i] == '1) ? IP4_GOOD : IP4_BAD;
      end
    end
    for (int j = 0; j < L4_CHECKS; j++) begin
      staged.l4_stage[j] = plan_q[SUM_AT].l4[j].stage;
      case (plan_q[SUM_AT].l4[j].plan)
        PLAN_UNVERIFIED: begin
          staged.l4[j].result = L4_UNVERIFIED;
        end
        PLAN_FINISH: begin
          staged.l4[j].result = (l4_sum[j] == '1) ? L4_GOOD : L4_BAD;
        end
        PLAN_PENDING: begin
          staged.l4[j].pending      = 1'b1;
          staged.l4[j].to_end       = plan_q[SUM_AT].l4[j].to_end;
          staged.l4[j].sum          = swap_bytes(l4_sum[j], plan_q[SUM_AT].l4[j].realign);
          staged.l4[j].range_end    = plan_q[SUM_AT].l4[j].range_end;
          staged.l4[j].nonzero_from = plan_q[SUM_AT].l4[j].nonzero_from;
        end
        default: begin
          staged.l4[j].result = L4_NONE;
        end
      endcase
    end
    staged.ip_length.pending = plan_q[SUM_AT].outer.valid;
    staged.ip_length.ip_end  = plan_q[SUM_AT].outer.ip_end;
    staged.ip_length_stage   = plan_q[SUM_AT].outer.stage;
  end

  staged_t [KEEP_AT:SUM_AT+1] staged_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else if (advance) begin
      staged_q[SUM_AT+1] <= staged;
      for (int k = SUM_AT + 2; k <= KEEP_AT; k++) begin
        staged_q[k] <= staged_q[k-1];
      end
    end
  end

  // checks of nodes past a TLV stop do not count
  result_t kept;

  always_comb begin
    kept = '0;
    for (int i = 0; i < IP4_CHECKS; i++) begin
      if (counts(keep, staged_q[KEEP_AT].ip4_stage[i])) begin
        kept.ip4[i] = staged_q[KEEP_AT].ip4[i];
      end
    end
    for (int j = 0; j < L4_CHECKS; j++) begin
      if (counts(keep, staged_q[KEEP_AT].l4_stage[j])) begin
        kept.l4[j] = staged_q[KEEP_AT].l4[j];
      end
    end
    if (counts(keep, staged_q[KEEP_AT].ip_length_stage)) begin
      kept.ip_length = staged_q[KEEP_AT].ip_length;
    end
  end

  result_t [OUT_AT:KEEP_AT+1] result_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (advance) begin
      result_q[KEEP_AT+1] <= kept;
      for (int k = KEEP_AT + 2; k <= OUT_AT; k++) begin
        result_q[k] <= result_q[k-1];
      end
    end
  end

  assign ip4       = result_q[OUT_AT].ip4;
  assign l4        = result_q[OUT_AT].l4;
  assign ip_length = result_q[OUT_AT].ip_length;

endmodule
