module rpe_stats_checker
  import rpe_pkg::*;
#(
    parameter int VISITS = 24,
    parameter int VISIT_COUNT_W = 5,
    parameter int EXC_COUNTERS = 14,
    parameter int PACKET_W = 2,
    parameter int TOTAL = 85
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       clear,
    input logic [      VISITS-1:0]                    visit_valid,
    input logic [    SEGMENTS-1:0]                    walk_valid,
    input exc_e [    SEGMENTS-1:0]                    walk_exc,
    input logic [       NODES-1:0][VISIT_COUNT_W-1:0] node_inc_next,
    input logic [EXC_COUNTERS-1:0][     PACKET_W-1:0] exc_inc_next,
    input logic [       NODES-1:0][VISIT_COUNT_W-1:0] node_inc,
    input logic [EXC_COUNTERS-1:0][     PACKET_W-1:0] exc_inc,
    input logic [    PACKET_W-1:0]                    in_inc,
    input logic [    PACKET_W-1:0]                    out_inc,
    input logic [    PACKET_W-1:0]                    ip4_bad_inc,
    input logic [    PACKET_W-1:0]                    l4_bad_inc,
    input logic [    PACKET_W-1:0]                    l4_unverified_inc,
    input logic [    PACKET_W-1:0]                    resumed_inc,
    input logic [    PACKET_W-1:0]                    ip_length_bad_inc,
    input logic [       TOTAL-1:0][             31:0] low,
    input logic [       TOTAL-1:0][             15:0] high,
    input logic [       TOTAL-1:0]                    carry
);

  localparam int SUM_W = 16;

  // every captured visit and walk lands in exactly one increment
  logic [SUM_W-1:0] visits_seen;
  logic [SUM_W-1:0] visits_counted;
  logic [SUM_W-1:0] walks_seen;
  logic [SUM_W-1:0] walks_counted;

  always_comb begin
    visits_seen = SUM_W'($countones(visit_valid));
    visits_counted = '0;
    for (int n = 0; n < NODES; n++) begin
      visits_counted = visits_counted + SUM_W'(node_inc_next[n]);
    end
    walks_seen = SUM_W'($countones(walk_valid));
    walks_counted = '0;
    for (int c = 0; c < EXC_COUNTERS; c++) begin
      walks_counted = walks_counted + SUM_W'(exc_inc_next[c]);
    end
  end

  a_no_visit_lost :
  assert property (@(posedge clk) disable iff (!rst_n) visits_counted == visits_seen);

  a_no_walk_lost :
  assert property (@(posedge clk) disable iff (!rst_n) walks_counted == walks_seen);

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_walk
    a_exc_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_valid[s] |-> int'(walk_exc[s]) < EXC_COUNTERS);
  end

  // the split add keeps the 48-bit value {high + carry, low} exact
  logic [TOTAL-1:0][47:0] value;
  logic [TOTAL-1:0][47:0] increment;

  always_comb begin
    for (int i = 0; i < TOTAL; i++) begin
      value[i] = {high[i] + 16'(carry[i]), low[i]};
      increment[i] = '0;
    end
    for (int n = 0; n < NODES; n++) begin
      increment[n] = 48'(node_inc[n]);
    end
    for (int c = 0; c < EXC_COUNTERS; c++) begin
      increment[NODES+c] = 48'(exc_inc[c]);
    end
    increment[NODES+EXC_COUNTERS]   = 48'(in_inc);
    increment[NODES+EXC_COUNTERS+1] = 48'(out_inc);
    increment[NODES+EXC_COUNTERS+2] = 48'(ip4_bad_inc);
    increment[NODES+EXC_COUNTERS+3] = 48'(l4_bad_inc);
    increment[NODES+EXC_COUNTERS+4] = 48'(l4_unverified_inc);
    increment[NODES+EXC_COUNTERS+5] = 48'(resumed_inc);
    increment[NODES+EXC_COUNTERS+6] = 48'(ip_length_bad_inc);
  end

  for (genvar i = 0; i < TOTAL; i++) begin : g_counter
    a_add :
    assert property (@(posedge clk) disable iff (!rst_n) !clear |=> value[i] == $past(
        value[i]
    ) + $past(
        increment[i]
    ));

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) clear |=> value[i] == '0);
  end

  c_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) visits_seen == SUM_W'(VISITS));

  c_carry :
  cover property (@(posedge clk) disable iff (!rst_n) |carry);

endmodule

bind rpe_stats rpe_stats_checker #(
    .VISITS       (VISITS),
    .VISIT_COUNT_W(VISIT_COUNT_W),
    .EXC_COUNTERS (EXC_COUNTERS),
    .PACKET_W     (PACKET_W),
    .TOTAL        (TOTAL)
) u_stats_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .visit_valid  (visit_valid),
    .walk_valid   (walk_valid),
    .walk_exc     (walk_exc),
    .node_inc_next(node_inc_next),
    .exc_inc_next (exc_inc_next),
    .node_inc     (node_inc),
    .exc_inc      (exc_inc),
    .in_inc       (in_inc),
    .out_inc      (out_inc),
    .ip4_bad_inc  (ip4_bad_inc),
    .l4_bad_inc   (l4_bad_inc),
    .l4_unverified_inc(l4_unverified_inc),
    .resumed_inc  (resumed_inc),
    .ip_length_bad_inc(ip_length_bad_inc),
    .low          (low),
    .high         (high),
    .carry        (carry)
);
