module rpe_stats
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    rpe_report_if.sink report[LANES],

    input logic [SEGMENTS-1:0] admit,
    input logic [SEGMENTS-1:0] tx_start,
    input logic [SEGMENTS-1:0] tx_end,
    input logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] tx_l4,
    input logic [SEGMENTS*$bits(ip_length_result_e)-1:0] tx_ip_length,

    rpe_reg_if.block regs
);

  localparam int VISITS = SEGMENTS * STAGES;
  localparam int VISIT_COUNT_W = $clog2(VISITS + 1);
  localparam int TREE_LEVELS = $clog2(VISITS);
  localparam int TREE_LEAVES = 1 << TREE_LEVELS;
  localparam int EXC_COUNTERS = int'(EXC_LAST) + 1;
  localparam int PACKET_W = $clog2(SEGMENTS + 1);

  localparam int RESULT_W = $bits(l4_result_e);
  localparam int IP_LENGTH_W = $bits(ip_length_result_e);

  // counter index: nodes, exception codes, packets in and out, then checksum and length results
  localparam int EXC_FIRST = NODES;
  localparam int PKT_IN_INDEX = EXC_FIRST + EXC_COUNTERS;
  localparam int PKT_OUT_INDEX = PKT_IN_INDEX + 1;
  localparam int IP4_BAD_INDEX = PKT_OUT_INDEX + 1;
  localparam int L4_BAD_INDEX = IP4_BAD_INDEX + 1;
  localparam int L4_UNVERIFIED_INDEX = L4_BAD_INDEX + 1;
  localparam int RESUMED_INDEX = L4_UNVERIFIED_INDEX + 1;
  localparam int IP_LENGTH_BAD_INDEX = RESUMED_INDEX + 1;
  localparam int TOTAL = IP_LENGTH_BAD_INDEX + 1;
  localparam int INDEX_W = $clog2(TOTAL);

  localparam logic [REG_WORD_W-1:0] WORD_CTRL = REG_STATS_CTRL[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_PKT_IN = REG_STATS_PKT_IN[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_PKT_OUT = REG_STATS_PKT_OUT[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_IP4_BAD = REG_STATS_IP4_BAD[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_L4_BAD = REG_STATS_L4_BAD[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_L4_UNVERIFIED = REG_STATS_L4_UNVERIFIED[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_RESUMED = REG_STATS_RESUMED[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_IP_LENGTH_BAD = REG_STATS_IP_LENGTH_BAD[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_EXC = REG_STATS_EXC[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_NODE = REG_STATS_NODE[11:2];

  walk_report_t [SEGMENTS-1:0] walk;
  logic                        clear;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_report
    assign walk[s] = report[s].report;
  end

  // a clear also empties the pipeline registers, because the events of the clear cycle and of
  // the two cycles before it are still in flight and must be dropped
  assign clear = regs.wr_en && (regs.wr_word == WORD_CTRL) && regs.wr_data[0];

  // event capture
  logic [  VISITS-1:0]             visit_valid;
  logic [  VISITS-1:0][NODE_W-1:0] visit_node;
  logic [SEGMENTS-1:0]             walk_valid;
  exc_e [SEGMENTS-1:0]             walk_exc;
  logic [SEGMENTS-1:0]             admit_seen;
  logic [SEGMENTS-1:0]             start_seen;
  logic [SEGMENTS-1:0]             ip4_bad_seen;
  logic [SEGMENTS-1:0]             l4_bad_seen;
  logic [SEGMENTS-1:0]             l4_unverified_seen;
  logic [SEGMENTS-1:0]             resumed_seen;
  logic [SEGMENTS-1:0]             ip_length_bad_seen;

  // checksum events: a walk with a bad header check, an end segment with a bad or unverified
  // check or a bad outer ip length
  logic [SEGMENTS-1:0] ip4_bad;
  logic [SEGMENTS-1:0] l4_bad;
  logic [SEGMENTS-1:0] l4_unverified;
  logic [SEGMENTS-1:0] resumed;
  logic [SEGMENTS-1:0] ip_length_bad;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      resumed[s]       = advance && walk[s].valid && walk[s].status.resumed;
      ip4_bad[s]       = 1'b0;
      l4_bad[s]        = 1'b0;
      l4_unverified[s] = 1'b0;
      for (int k = 0; k < IP4_CHECKS; k++) begin
        if (walk[s].status.ext.ip4[k] == IP4_BAD) begin
          ip4_bad[s] = advance && walk[s].valid;
        end
      end
      for (int k = 0; k < L4_CHECKS; k++) begin
        if (l4_result_e'(tx_l4[(s*L4_CHECKS+k)*RESULT_W+:RESULT_W]) == L4_BAD) begin
          l4_bad[s] = tx_end[s];
        end
        if (l4_result_e'(tx_l4[(s*L4_CHECKS+k)*RESULT_W+:RESULT_W]) == L4_UNVERIFIED) begin
          l4_unverified[s] = tx_end[s];
        end
      end
      ip_length_bad[s] = tx_end[s] &&
          (ip_length_result_e'(tx_ip_length[s*IP_LENGTH_W+:IP_LENGTH_W]) == IPLEN_BAD);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      visit_valid <= '0;
      walk_valid  <= '0;
      admit_seen  <= '0;
      start_seen  <= '0;
      ip4_bad_seen <= '0;
      l4_bad_seen <= '0;
      l4_unverified_seen <= '0;
      resumed_seen <= '0;
      ip_length_bad_seen <= '0;
    end else begin
      for (int s = 0; s < SEGMENTS; s++) begin
        for (int k = 0; k < STAGES; k++) begin
          visit_valid[s*STAGES+k] <= advance && walk[s].valid && walk[s].node_valid[k];
        end
        walk_valid[s] <= advance && walk[s].valid;
      end
      admit_seen <= admit;
      start_seen <= tx_start;
      ip4_bad_seen <= ip4_bad;
      l4_bad_seen <= l4_bad;
      l4_unverified_seen <= l4_unverified;
      resumed_seen <= resumed;
      ip_length_bad_seen <= ip_length_bad;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int k = 0; k < STAGES; k++) begin
        visit_node[s*STAGES+k] <= walk[s].node_trail[k];
      end
      walk_exc[s] <= walk[s].status.exc;
    end
  end

  // per-cycle increments
  function automatic logic [PACKET_W-1:0] packets(input logic [SEGMENTS-1:0] bits);
    logic [PACKET_W-1:0] sum;
    sum = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      sum = sum + PACKET_W'(bits[s]);
    end
    return sum;
  endfunction

  function automatic logic [VISIT_COUNT_W-1:0] tally(input logic [VISITS-1:0] bits);
    logic [TREE_LEVELS:0][TREE_LEAVES-1:0][VISIT_COUNT_W-1:0] level_sum;
    level_sum = '0;
    for (int i = 0; i < VISITS; i++) begin
      level_sum[0][i] = VISIT_COUNT_W'(bits[i]);
    end
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      for (int i = 0; i < (TREE_LEAVES >> level); i++) begin
        level_sum[level][i] = level_sum[level-1][2*i] + level_sum[level-1][2*i+1];
      end
    end
    return level_sum[TREE_LEVELS][0];
  endfunction

  logic [NODES-1:0][VISIT_COUNT_W-1:0] node_inc_next;
  logic [NODES-1:0][VISIT_COUNT_W-1:0] node_inc;
  logic [EXC_COUNTERS-1:0][PACKET_W-1:0] exc_inc_next;
  logic [EXC_COUNTERS-1:0][PACKET_W-1:0] exc_inc;
  logic [PACKET_W-1:0] in_inc;
  logic [PACKET_W-1:0] out_inc;
  logic [PACKET_W-1:0] ip4_bad_inc;
  logic [PACKET_W-1:0] l4_bad_inc;
  logic [PACKET_W-1:0] l4_unverified_inc;
  logic [PACKET_W-1:0] resumed_inc;
  logic [PACKET_W-1:0] ip_length_bad_inc;

  // compare and count, one tree per node id
  for (genvar n = 0; n < NODES; n++) begin : g_tally
    logic [VISITS-1:0] hit;

    always_comb begin
      for (int v = 0; v < VISITS; v++) begin
        hit[v] = visit_valid[v] && (visit_node[v] == NODE_W'(n));
      end
    end

    assign node_inc_next[n] = tally(hit);
  end

  always_comb begin
    for (int c = 0; c < EXC_COUNTERS; c++) begin
      exc_inc_next[c] = '0;
      for (int s = 0; s < SEGMENTS; s++) begin
        if (walk_valid[s] && (walk_exc[s] == exc_e'(c))) begin
          exc_inc_next[c] = exc_inc_next[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      node_inc <= '0;
      exc_inc  <= '0;
      in_inc   <= '0;
      out_inc  <= '0;
      ip4_bad_inc <= '0;
      l4_bad_inc <= '0;
      l4_unverified_inc <= '0;
      resumed_inc <= '0;
      ip_length_bad_inc <= '0;
    end else begin
      node_inc <= node_inc_next;
      exc_inc  <= exc_inc_next;
      in_inc   <= packets(admit_seen);
      out_inc  <= packets(start_seen);
      ip4_bad_inc <= packets(ip4_bad_seen);
      l4_bad_inc <= packets(l4_bad_seen);
      l4_unverified_inc <= packets(l4_unverified_seen);
      resumed_inc <= packets(resumed_seen);
      ip_length_bad_inc <= packets(ip_length_bad_seen);
    end
  end

  // counters
  logic [TOTAL-1:0][31:0] low;
  logic [TOTAL-1:0][15:0] high;
  logic [TOTAL-1:0]       carry;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    rpe_stats_counter #(
        .INC_W(VISIT_COUNT_W)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(node_inc[n]),
        .low      (low[n]),
        .high     (high[n]),
        .carry    (carry[n])
    );
  end

  for (genvar c = 0; c < EXC_COUNTERS; c++) begin : g_exc
    rpe_stats_counter #(
        .INC_W(PACKET_W)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(exc_inc[c]),
        .low      (low[EXC_FIRST+c]),
        .high     (high[EXC_FIRST+c]),
        .carry    (carry[EXC_FIRST+c])
    );
  end

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_pkt_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(in_inc),
      .low      (low[PKT_IN_INDEX]),
      .high     (high[PKT_IN_INDEX]),
      .carry    (carry[PKT_IN_INDEX])
  );

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_pkt_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(out_inc),
      .low      (low[PKT_OUT_INDEX]),
      .high     (high[PKT_OUT_INDEX]),
      .carry    (carry[PKT_OUT_INDEX])
  );

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_ip4_bad (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(ip4_bad_inc),
      .low      (low[IP4_BAD_INDEX]),
      .high     (high[IP4_BAD_INDEX]),
      .carry    (carry[IP4_BAD_INDEX])
  );

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_l4_bad (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(l4_bad_inc),
      .low      (low[L4_BAD_INDEX]),
      .high     (high[L4_BAD_INDEX]),
      .carry    (carry[L4_BAD_INDEX])
  );

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_l4_unverified (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(l4_unverified_inc),
      .low      (low[L4_UNVERIFIED_INDEX]),
      .high     (high[L4_UNVERIFIED_INDEX]),
      .carry    (carry[L4_UNVERIFIED_INDEX])
  );

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_resumed (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(resumed_inc),
      .low      (low[RESUMED_INDEX]),
      .high     (high[RESUMED_INDEX]),
      .carry    (carry[RESUMED_INDEX])
  );

  rpe_stats_counter #(
      .INC_W(PACKET_W)
  ) u_ip_length_bad (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(ip_length_bad_inc),
      .low      (low[IP_LENGTH_BAD_INDEX]),
      .high     (high[IP_LENGTH_BAD_INDEX]),
      .carry    (carry[IP_LENGTH_BAD_INDEX])
  );

  // read decode, every counter is a low word and a high word
  logic               rd_counter;
  logic               rd_zero;
  logic               rd_ctrl;
  logic [INDEX_W-1:0] rd_index;
  logic [       31:0] rd_low;
  logic [       15:0] rd_high;
  logic [       15:0] hold;

  always_comb begin
    rd_counter = 1'b0;
    rd_zero    = 1'b0;
    rd_ctrl    = (regs.rd_word == WORD_CTRL);
    rd_index   = '0;
    if (regs.rd_word[REG_WORD_W-1:1] == WORD_PKT_IN[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(PKT_IN_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:1] == WORD_PKT_OUT[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(PKT_OUT_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:1] == WORD_IP4_BAD[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(IP4_BAD_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:1] == WORD_L4_BAD[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(L4_BAD_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:1] == WORD_L4_UNVERIFIED[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(L4_UNVERIFIED_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:1] == WORD_RESUMED[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(RESUMED_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:1] == WORD_IP_LENGTH_BAD[REG_WORD_W-1:1]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(IP_LENGTH_BAD_INDEX);
    end else if (regs.rd_word[REG_WORD_W-1:5] == WORD_EXC[REG_WORD_W-1:5]) begin
      if (int'(regs.rd_word[4:1]) < EXC_COUNTERS) begin
        rd_counter = 1'b1;
        rd_index   = INDEX_W'(EXC_FIRST) + INDEX_W'(regs.rd_word[4:1]);
      end else begin
        rd_zero = 1'b1;
      end
    end else if (regs.rd_word[REG_WORD_W-1:7] == WORD_NODE[REG_WORD_W-1:7]) begin
      rd_counter = 1'b1;
      rd_index   = INDEX_W'(regs.rd_word[6:1]);
    end
  end

  assign rd_low  = rd_counter ? low[rd_index] : '0;
  assign rd_high = rd_counter ? high[rd_index] + 16'(carry[rd_index]) : '0;

  // a low word read copies the high half of the same value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (regs.rd_en && (rd_counter || rd_zero) && !regs.rd_word[0]) begin
      hold <= rd_high;
    end
  end

  always_comb begin
    regs.rd_data  = '0;
    regs.rd_error = !(rd_counter || rd_zero || rd_ctrl);
    if (rd_counter || rd_zero) begin
      regs.rd_data = regs.rd_word[0] ? {16'd0, hold} : rd_low;
    end
  end

  // only the clear word is writable
  assign regs.wr_error = (regs.wr_word != WORD_CTRL);

endmodule
