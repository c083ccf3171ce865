module rpe_csum_check
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // open packet dropped, as at reset
    input logic clear,

    // the beat that leaves the delay line next
    input logic                                 ahead_valid,
    input logic [SEGMENTS-1:0]                  ahead_sop,
    input logic [SEGMENTS-1:0]                  ahead_eop,
    input logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] ahead_count,
    input logic [SEGMENTS-1:0][     CSUM_W-1:0] ahead_sum,

    // lane parts of the packets starting in that beat
    input logic            [SEGMENTS-1:0]                lane_valid,
    input logic            [SEGMENTS-1:0]                lane_gap,
    input l4_part_t        [SEGMENTS-1:0][L4_CHECKS-1:0] lane_l4,
    input ip_length_part_t [SEGMENTS-1:0]                lane_ip_length,

    // the beat leaving the delay line
    input logic [  BEAT_W-1:0] line_data,
    input logic [SEGMENTS-1:0] line_mac_err,
    input logic [SEGMENTS-1:0] line_trunc,

    output l4_result_e [SEGMENTS-1:0][L4_CHECKS-1:0] result,
    output ip_length_result_e [SEGMENTS-1:0] ip_length
);

  localparam int SEG_SHIFT = $clog2(SEG_BYTES);
  // one spare bit, so that a saturated count never equals an IP end
  localparam int SEGS_W = IP_END_W - SEG_SHIFT + 1;
  localparam int LENGTH_W = SEGS_W + SEG_SHIFT + 1;
  // The running sum keeps its carries unfolded. It takes its own carries and up to SEGMENTS sums
  // each cycle, which stays below 0x30001 for two segments and below 0x50003 for four.
  localparam int RUN_W = CSUM_W + $clog2(SEGMENTS + 2);
  localparam logic [RUN_W-1:0] ONES_ONCE = RUN_W'(17'h0ffff);
  localparam logic [RUN_W-1:0] ONES_TWICE = RUN_W'(17'h1fffe);
  localparam int SCAN_W = SEG_SHIFT + 1;
  localparam logic [SCAN_W-1:0] SCAN_ALL = SCAN_W'(SEG_BYTES);

  if (SUM_OFFSET_W != SEG_SHIFT + 1) begin : g_offset_check
    $error("rpe_csum_check: a range start must lie in the first two segments of the running sum");
  end

  typedef struct packed {
    l4_result_e        result;
    logic              pending;
    logic              to_end;
    logic [CSUM_W-1:0] sum;
    logic              nonzero;
  } end_part_t;

  typedef struct packed {
    logic                     open;
    logic                     skip;
    logic [SEGS_W-1:0]        segs;
    logic [1:0]               added;
    l4_part_t [L4_CHECKS-1:0] part;
    ip_length_part_t          outer;
  } packet_t;

  // open packet
  packet_t                                                      packet_q;
  packet_t                                                      packet_d;
  logic            [   RUN_W-1:0]                               run_q;

  // segments of the next beat in order, each seeing the state the one before left
  logic            [SEGMENTS-1:0]                               starts;
  logic            [SEGMENTS-1:0]                               continues;
  logic            [SEGMENTS-1:0]                               adds;
  logic            [SEGMENTS-1:0]                               ends;
  logic            [SEGMENTS-1:0][ LENGTH_W-1:0]                length;
  l4_part_t        [SEGMENTS-1:0][L4_CHECKS-1:0]                end_part;
  ip_length_part_t [SEGMENTS-1:0]                               end_outer;

  // bytes of each added segment that lie in a range, scanned for a non-zero byte
  logic            [SEGMENTS-1:0][L4_CHECKS-1:0]                scan;
  logic            [SEGMENTS-1:0][L4_CHECKS-1:0][SEG_SHIFT-1:0] scan_from;
  logic            [SEGMENTS-1:0][   SCAN_W-1:0]                scan_stop;

  // Segments of the packet before each segment, counted from the nearest start of the beat or
  // from the count carried in. Each position is formed on its own rather than from the one
  // before it, to keep a chain of saturating increments out of the path to the range end compare.
  logic [SEGMENTS-1:0][SEGS_W-1:0] carried;
  logic [SEGMENTS-1:0][SEGS_W-1:0] earlier;

  always_comb begin
    logic [SEGS_W+1:0] wide;
    for (int s = 0; s < SEGMENTS; s++) begin
      wide       = (SEGS_W + 2)'(packet_q.segs) + (SEGS_W + 2)'(s);
      carried[s] = (wide > (SEGS_W + 2)'({SEGS_W{1'b1}})) ? '1 : wide[SEGS_W-1:0];
      earlier[s] = carried[s];
      for (int t = 0; t < s; t++) begin
        if (ahead_sop[t]) begin
          earlier[s] = SEGS_W'(s - t);
        end
      end
    end
  end

  always_comb begin
    packet_t                    packet;
    logic    [      SEGS_W-1:0] prior;
    logic    [SUM_OFFSET_W-1:0] offset;
    packet = packet_q;
    for (int s = 0; s < SEGMENTS; s++) begin
      starts[s]    = ahead_valid && ahead_sop[s];
      continues[s] = ahead_valid && !ahead_sop[s] && packet.open;
      adds[s]      = continues[s] && !packet.skip;
      ends[s]      = (starts[s] || continues[s]) && ahead_eop[s];
      prior        = starts[s] ? '0 : earlier[s];

      if ((ahead_count[s] == '0) || (int'(ahead_count[s]) > SEG_BYTES)) begin
        length[s] = LENGTH_W'({prior, SEG_SHIFT'(0)}) + LENGTH_W'(SEG_BYTES);
      end else begin
        length[s] = LENGTH_W'({prior, SEG_SHIFT'(0)}) + LENGTH_W'(ahead_count[s]);
      end

      if (starts[s] || continues[s]) begin
        packet.open = !ahead_eop[s];
        packet.segs = (prior == '1) ? prior : prior + 1'b1;
      end
      if (starts[s]) begin
        // the window holds the next segment too, unless the packet has a head gap
        packet.skip  = !lane_gap[s];
        packet.added = '0;
        packet.part  = lane_valid[s] ? lane_l4[s] : '0;
        packet.outer = lane_valid[s] ? lane_ip_length[s] : '0;
      end else if (continues[s]) begin
        packet.skip = 1'b0;
      end
      end_part[s]  = packet.part;
      end_outer[s] = packet.outer;

      // a range start lies in the first or second added segment
      for (int k = 0; k < L4_CHECKS; k++) begin
        offset          = packet.part[k].nonzero_from;
        scan[s][k]      = adds[s];
        scan_from[s][k] = '0;
        if (packet.added == 2'd0) begin
          scan[s][k]      = adds[s] && !offset[SEG_SHIFT];
          scan_from[s][k] = offset[SEG_SHIFT-1:0];
        end else if ((packet.added == 2'd1) && offset[SEG_SHIFT]) begin
          scan_from[s][k] = offset[SEG_SHIFT-1:0];
        end
      end
      if (adds[s] && (packet.added != 2'd2)) begin
        packet.added = packet.added + 1'b1;
      end

      if (ahead_eop[s] && (ahead_count[s] != '0) && (int'(ahead_count[s]) < SEG_BYTES)) begin
        scan_stop[s] = SCAN_W'(ahead_count[s]);
      end else begin
        scan_stop[s] = SCAN_ALL;
      end
    end
    packet_d = packet;
    if (!packet.open) begin
      packet_d.part  = '0;
      packet_d.outer = '0;
    end
  end

  // Running sum up to each segment, each one carry-propagate add over masked operands. A start
  // masks the operands before it, so no segment's sum waits on the one before it.
  logic [    SEGMENTS-1:0][CSUM_W-1:0]               addend;
  logic [    SEGMENTS-1:0][ RUN_W-1:0]               end_run;
  logic [    SEGMENTS-1:0][SEGMENTS-1:0][CSUM_W-1:0] operand;
  logic [    SEGMENTS-1:0]                           keep_run;
  logic [      CSUM_W-1:0]                           run_low;
  logic [RUN_W-CSUM_W-1:0]                           run_high;

  always_comb begin
    logic fresh;
    for (int s = 0; s < SEGMENTS; s++) begin
      addend[s] = adds[s] ? ahead_sum[s] : '0;
    end
    run_low  = run_q[CSUM_W-1:0];
    run_high = run_q[RUN_W-1:CSUM_W];
    for (int s = 0; s < SEGMENTS; s++) begin
      operand[s] = '0;
      fresh = 1'b0;
      for (int t = s; t >= 0; t--) begin
        operand[s][t] = fresh ? '0 : addend[t];
        fresh = fresh || starts[t];
      end
      keep_run[s] = !fresh;
    end
    for (int s = 0; s < SEGMENTS; s++) begin
      end_run[s] = RUN_W'(keep_run[s] ? run_low : '0) + RUN_W'(keep_run[s] ? run_high : '0);
      for (int t = 0; t < SEGMENTS; t++) begin
        end_run[s] = end_run[s] + RUN_W'(operand[s][t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      packet_q <= '0;
      run_q    <= '0;
    end else if (advance) begin
      packet_q <= packet_d;
      run_q    <= end_run[SEGMENTS-1];
    end
  end

  // ends of the next beat, with their sums and length compares
  logic            [SEGMENTS-1:0]                end_q;
  logic            [SEGMENTS-1:0][    RUN_W-1:0] end_run_q;
  logic            [SEGMENTS-1:0][L4_CHECKS-1:0] end_length_q;
  end_part_t       [SEGMENTS-1:0][L4_CHECKS-1:0] end_part_q;
  ip_length_part_t [SEGMENTS-1:0]                end_outer_q;
  logic            [SEGMENTS-1:0][ LENGTH_W-1:0] end_packet_length_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      end_q <= '0;
    end else if (advance) begin
      end_q <= ends;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        end_run_q[s] <= end_run[s];
        end_outer_q[s] <= end_outer[s];
        end_packet_length_q[s] <= length[s];
        for (int k = 0; k < L4_CHECKS; k++) begin
          end_length_q[s][k] <= (LENGTH_W'(end_part[s][k].range_end) == length[s]);
          end_part_q[s][k] <= '{
              result: end_part[s][k].result,
              pending: end_part[s][k].pending,
              to_end: end_part[s][k].to_end,
              sum: end_part[s][k].sum,
              nonzero: end_part[s][k].nonzero_from != '0
          };
        end
      end
    end
  end

  // scan windows of the next beat
  logic [SEGMENTS-1:0]                               start_q;
  logic [SEGMENTS-1:0][L4_CHECKS-1:0]                scan_q;
  logic [SEGMENTS-1:0][L4_CHECKS-1:0][SEG_SHIFT-1:0] scan_from_q;
  logic [SEGMENTS-1:0][   SCAN_W-1:0]                scan_stop_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      start_q <= '0;
      scan_q  <= '0;
    end else if (advance) begin
      start_q <= starts;
      scan_q  <= scan;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      scan_from_q <= scan_from;
      scan_stop_q <= scan_stop;
    end
  end

  // non-zero bytes of the leaving beat at or past each range start, carried to the packet's end
  logic [ SEGMENTS-1:0][SEG_BYTES-1:0] byte_set;
  logic [ SEGMENTS-1:0][L4_CHECKS-1:0] hit;
  logic [ SEGMENTS-1:0][L4_CHECKS-1:0] found;
  logic [L4_CHECKS-1:0]                found_d;
  logic [L4_CHECKS-1:0]                found_q;

  always_comb begin
    logic [SEG_BYTES-1:0] below_stop;
    logic [SEG_BYTES-1:0] from_start;
    for (int s = 0; s < SEGMENTS; s++) begin
      below_stop = ~({SEG_BYTES{1'b1}} << scan_stop_q[s]);
      for (int b = 0; b < SEG_BYTES; b++) begin
        byte_set[s][b] = (line_data[8*(s*SEG_BYTES+b)+:8] != '0) && below_stop[b];
      end
      for (int k = 0; k < L4_CHECKS; k++) begin
        from_start = {SEG_BYTES{1'b1}} << scan_from_q[s][k];
        hit[s][k]  = scan_q[s][k] && ((byte_set[s] & from_start) != '0);
      end
    end
  end

  always_comb begin
    found_d = found_q;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (start_q[s]) begin
        found_d = '0;
      end
      found_d  = found_d | hit[s];
      found[s] = found_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      found_q <= '0;
    end else if (advance) begin
      found_q <= found_d;
    end
  end

  // results beside the beat
  // a sum folds to 0xffff exactly when the unfolded total is 0xffff or 0x1fffe
  logic       [SEGMENTS-1:0][L4_CHECKS-1:0][RUN_W-1:0] total;
  logic       [SEGMENTS-1:0][L4_CHECKS-1:0]            sum_good;
  logic       [SEGMENTS-1:0][L4_CHECKS-1:0]            sum_nonzero;
  l4_result_e [SEGMENTS-1:0][L4_CHECKS-1:0]            decided;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int k = 0; k < L4_CHECKS; k++) begin
        total[s][k] = RUN_W'(end_part_q[s][k].sum) + RUN_W'(end_run_q[s][CSUM_W-1:0])
            + RUN_W'(end_run_q[s][RUN_W-1:CSUM_W]);
        sum_good[s][k] = (total[s][k] == ONES_ONCE) || (total[s][k] == ONES_TWICE);
        sum_nonzero[s][k] = !end_part_q[s][k].nonzero || found[s][k];

        if (!end_part_q[s][k].pending) begin
          decided[s][k] = end_part_q[s][k].result;
        end else if (end_part_q[s][k].to_end || end_length_q[s][k]) begin
          decided[s][k] = (sum_good[s][k] && sum_nonzero[s][k]) ? L4_GOOD : L4_BAD;
        end else begin
          decided[s][k] = L4_UNVERIFIED;
        end

        if ((decided[s][k] != L4_NONE) && (line_mac_err[s] || line_trunc[s])) begin
          decided[s][k] = L4_UNVERIFIED;
        end

        result[s][k] = end_q[s] ? decided[s][k] : L4_NONE;
      end
    end
  end

  // outer ip end against the packet length, with a trailer allowed
  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      if (!end_q[s] || !end_outer_q[s].pending) begin
        ip_length[s] = IPLEN_NONE;
      end else if (line_trunc[s]) begin
        ip_length[s] = IPLEN_UNVERIFIED;
      end else if (LENGTH_W'(end_outer_q[s].ip_end) > end_packet_length_q[s]) begin
        ip_length[s] = IPLEN_BAD;
      end else begin
        ip_length[s] = IPLEN_GOOD;
      end
    end
  end

endmodule
