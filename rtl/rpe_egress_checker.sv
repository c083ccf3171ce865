module rpe_egress_checker
  import rpe_pkg::*;
#(
    parameter int PASS_LATENCY = LATENCY2
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic                pass_enable,
    input logic                pass_clear,
    input logic [SEGMENTS-1:0] resumed,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the valid bits of the second-pass results
    input lane_out_t    [PASS_LANES-1:0] pass_out,
    input walk_report_t [PASS_LANES-1:0] pass_walk,
    /* verilator lint_on UNUSEDSIGNAL */

    input beat_t                    beat_in,
    input lane_out_t [SEGMENTS-1:0] lane_out,
    input logic                     line_valid,
    input logic      [SEGMENTS-1:0] line_sop,
    input logic      [SEGMENTS-1:0] meta_valid,
    input logic                     push,

    input logic                            tvalid,
    input logic                            tready,
    input logic [              BEAT_W-1:0] tdata,
    input logic [            SEGMENTS-1:0] tsop,
    input logic [            SEGMENTS-1:0] teop,
    input logic [SEGMENTS*SEG_COUNT_W-1:0] tcount,
    input logic [            SEGMENTS-1:0] terr,
    input logic [     SEGMENTS*PORT_W-1:0] tport,
    input logic [            SEGMENTS-1:0] ttrunc,
    input logic [       SEGMENTS*MD_W-1:0] tmeta,
    input logic [   SEGMENTS*STATUS_W-1:0] tstatus,
    input logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] tl4,
    input logic [SEGMENTS*$bits(ip_length_result_e)-1:0] tiplen,

    // checksum running sum
    input logic                                  ahead_valid,
    input logic       [SEGMENTS-1:0]             ahead_sop,
    input logic       [SEGMENTS-1:0]             ahead_eop,
    input logic       [SEGMENTS-1:0][CSUM_W-1:0] ahead_sum,
    input logic       [SEGMENTS-1:0]             lane_start,
    input logic                                  line_eop_valid,
    input logic       [SEGMENTS-1:0]             line_eop,
    input logic                                  csum_open,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the pending bits of the open packet's checks
    input l4_part_t   [L4_CHECKS-1:0]            csum_part,
    input ip_length_part_t                       csum_outer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  csum_open_next,
    input logic       [IP_END_W-$clog2(SEG_BYTES):0]          csum_segs,
    input logic       [IP_END_W-$clog2(SEG_BYTES):0]          csum_segs_next,
    input logic       [SEGMENTS-1:0]             csum_ends,
    input logic       [SEGMENTS-1:0]             csum_end_q
);

  localparam int SEG_W = SEG_BYTES * 8;
  localparam int TAG_BYTES = 8;
  localparam int FOLD_W = 128;
  localparam int LONGEST = (PASS_LATENCY > LATENCY) ? PASS_LATENCY : LATENCY;
  localparam int QUEUE_W = $clog2(LONGEST + 4);
  localparam int QUEUE_SIZE = 1 << QUEUE_W;
  localparam int STAMP_W = 32;

  typedef struct packed {
    logic [SEGMENTS-1:0]                  sop;
    logic [SEGMENTS-1:0]                  eop;
    logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] count;
    logic [SEGMENTS-1:0]                  mac_err;
    logic [SEGMENTS-1:0][PORT_W-1:0]      port;
    logic [SEGMENTS-1:0]                  trunc;
    logic [SEGMENTS-1:0][TAG_BYTES*8-1:0] bytes;
    logic [STAMP_W-1:0]                   stamp;
  } beat_tag_t;

  typedef struct packed {
    logic [FOLD_W-1:0]   md;
    logic [STATUS_W-1:0] status;
    logic [STAMP_W-1:0]  stamp;
  } meta_tag_t;

  function automatic logic [FOLD_W-1:0] fold(input logic [MD_W-1:0] md);
    logic [FOLD_W-1:0] result;
    result = '0;
    for (int w = 0; w < MD_W / FOLD_W; w++) begin
      result = result ^ md[w*FOLD_W+:FOLD_W];
    end
    return result;
  endfunction

  // unstalled cycles up to and including this one
  logic [STAMP_W-1:0] unstalled;
  logic [STAMP_W-1:0] stamp_now;

  assign stamp_now = unstalled + STAMP_W'(advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unstalled <= '0;
    end else begin
      unstalled <= stamp_now;
    end
  end

  // a beat is first presented when the port was empty or took its last beat
  logic held_q;
  logic first_shown;

  assign first_shown = tvalid && !held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= tvalid && !tready;
    end
  end

  // shadow queue of the beats entering the delay line
  beat_tag_t [QUEUE_SIZE-1:0] beat_queue;
  logic      [     QUEUE_W:0] beat_written;
  logic      [     QUEUE_W:0] beat_shown;
  logic      [     QUEUE_W:0] beat_count;
  beat_tag_t                  beat_front;
  beat_tag_t                  beat_in_tag;
  beat_tag_t                  beat_out_tag;

  always_comb begin
    beat_in_tag.sop      = beat_in.sop;
    beat_in_tag.eop      = beat_in.eop;
    beat_in_tag.count    = beat_in.count;
    beat_in_tag.mac_err  = beat_in.mac_err;
    beat_in_tag.port     = beat_in.port;
    beat_in_tag.trunc    = beat_in.trunc;
    beat_in_tag.stamp    = stamp_now;
    beat_out_tag.sop     = tsop;
    beat_out_tag.eop     = teop;
    beat_out_tag.count   = tcount;
    beat_out_tag.mac_err = terr;
    beat_out_tag.port    = tport;
    beat_out_tag.trunc   = ttrunc;
    beat_out_tag.stamp   = beat_front.stamp;
    for (int s = 0; s < SEGMENTS; s++) begin
      beat_in_tag.bytes[s]  = beat_in.data[s*SEG_W+:TAG_BYTES*8];
      beat_out_tag.bytes[s] = tdata[s*SEG_W+:TAG_BYTES*8];
    end
  end

  assign beat_count = beat_written - beat_shown;
  assign beat_front = beat_queue[beat_shown[QUEUE_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_written <= '0;
      beat_shown   <= '0;
    end else begin
      if (advance && beat_in.valid) begin
        beat_queue[beat_written[QUEUE_W-1:0]] <= beat_in_tag;
        beat_written <= beat_written + 1'b1;
      end
      if (first_shown) begin
        beat_shown <= beat_shown + 1'b1;
      end
    end
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_shown |-> (beat_count != '0) && (beat_out_tag == beat_front));

  logic [STAMP_W-1:0] latency;

  assign latency = pass_enable ? STAMP_W'(PASS_LATENCY) : STAMP_W'(LATENCY);

  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_shown |-> (stamp_now - beat_front.stamp) == latency);

  // second pass: each lane's result is used exactly when one packet of its pair resumed
  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pass
    logic [1:0] pair_resumed;
    logic       second_valid;

    assign pair_resumed = resumed[2*p+:2];
    assign second_valid = pass_out[p].valid;

    a_second_with_resumed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (second_valid == (pair_resumed != '0)) && !(&pair_resumed));

    a_second_report_with_result :
    assert property (@(posedge clk) disable iff (!rst_n) pass_walk[p].valid == second_valid);

    a_second_off :
    assert property (@(posedge clk) disable iff (!rst_n) !pass_enable |-> !second_valid);
  end

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_clear |-> (beat_count == '0) && !tvalid);

  c_resumed_leaves :
  cover property (@(posedge clk) disable iff (!rst_n) advance && (resumed != '0));

  // metadata queues, one per lane
  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment
    meta_tag_t [QUEUE_SIZE-1:0] meta_queue;
    logic      [     QUEUE_W:0] meta_written;
    logic      [     QUEUE_W:0] meta_shown;
    logic      [     QUEUE_W:0] meta_count;
    meta_tag_t                  meta_front;
    logic                       meta_leaves;

    assign meta_count  = meta_written - meta_shown;
    assign meta_front  = meta_queue[meta_shown[QUEUE_W-1:0]];
    assign meta_leaves = first_shown && tsop[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        meta_written <= '0;
        meta_shown   <= '0;
      end else begin
        if (advance && lane_out[s].valid) begin
          meta_queue[meta_written[QUEUE_W-1:0]] <= '{
              md: fold(lane_out[s].md),
              status: lane_out[s].status,
              stamp: stamp_now
          };
          meta_written <= meta_written + 1'b1;
        end
        if (meta_leaves) begin
          meta_shown <= meta_shown + 1'b1;
        end
      end
    end

    a_start_has_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        meta_leaves |-> (meta_count != '0) &&
        (fold(
        tmeta[s*MD_W+:MD_W]
    ) == meta_front.md) && (tstatus[s*STATUS_W+:STATUS_W] == meta_front.status) &&
        ((stamp_now - meta_front.stamp) == STAMP_W'(LAT_EGRESS)));

    a_meta_beside_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance |-> meta_valid[s] == (line_valid && line_sop[s]));

    a_no_start_no_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && !tsop[s] |-> tmeta[s*MD_W+:MD_W] == '0 && tstatus[s*STATUS_W+:STATUS_W] == '0);
  end

  // advance enable
  a_advance_after_reset :
  assert property (@(posedge clk) !rst_n |=> advance);
  a_advance_registered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> advance == $past(
      tready || !tvalid
  ));
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  // output buffer occupancy
  logic [1:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + 2'(push) - 2'(tvalid && tready);
    end
  end

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == 2'd2 |-> !push);
  a_buffer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 2'd2);
  a_valid_means_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == (occupancy != 2'd0));

  // transmit stream stability
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tsop
  ) && $stable(
      teop
  ) && $stable(
      tcount
  ) && $stable(
      terr
  ) && $stable(
      tport
  ) && $stable(
      ttrunc
  ));
  a_side_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tmeta
  ) && $stable(
      tstatus
  ));

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);

  // checksum framing: at most one packet open, a start only outside it, an end only inside it
  logic [SEGMENTS-1:0] open_before;
  logic [SEGMENTS-1:0] start_inside;

  always_comb begin
    logic open;
    open = csum_open;
    for (int s = 0; s < SEGMENTS; s++) begin
      open_before[s] = open;
      open = (ahead_sop[s] || open) && !ahead_eop[s];
    end
    start_inside = ahead_sop & open_before;
  end

  a_csum_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_valid |-> start_inside == '0);
  a_csum_end_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_valid |-> (ahead_eop & ~csum_ends) == '0);
  logic [L4_CHECKS-1:0] csum_pending;
  logic [L4_CHECKS-1:0] csum_offset;

  always_comb begin
    for (int k = 0; k < L4_CHECKS; k++) begin
      csum_pending[k] = csum_part[k].pending;
      csum_offset[k]  = csum_part[k].nonzero_from != '0;
    end
  end

  a_csum_pending_open :
  assert property (@(posedge clk) disable iff (!rst_n) csum_pending != '0 |-> csum_open);

  // a range start inside the running sum comes only with a pending check
  a_csum_offset_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (csum_offset & ~csum_pending) == '0);
  a_csum_lane_beside_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> lane_start == (ahead_valid ? ahead_sop : '0));
  a_csum_end_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> csum_end_q == (line_eop_valid ? line_eop : '0));

  // the segment count of a packet never wraps
  a_csum_length_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_valid && (ahead_sop == '0) && csum_open |-> csum_segs_next >= csum_segs);

  a_csum_idle_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ahead_valid |-> csum_open_next == csum_open && csum_segs_next == csum_segs);

  // every result is zero on a segment without an end
  for (genvar s = 0; s < SEGMENTS; s++) begin : g_l4_segment
    localparam int L4_W = L4_CHECKS * $bits(l4_result_e);

    a_l4_only_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && !teop[s] |-> tl4[s*L4_W+:L4_W] == '0);
  end

  a_l4_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(tl4));

  // the outer ip length result, beside each end segment like the L4 results
  localparam int IPLEN_W = $bits(ip_length_result_e);

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_iplen_segment
    ip_length_result_e result;

    assign result = ip_length_result_e'(tiplen[s*IPLEN_W+:IPLEN_W]);

    a_iplen_only_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && !teop[s] |-> result == IPLEN_NONE);

    a_iplen_truncated :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && teop[s] && ttrunc[s] |-> (result == IPLEN_NONE) || (result == IPLEN_UNVERIFIED));

    a_iplen_unverified_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && (result == IPLEN_UNVERIFIED) |-> ttrunc[s]);
  end

  a_iplen_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(tiplen));

  a_csum_outer_open :
  assert property (@(posedge clk) disable iff (!rst_n) csum_outer.pending |-> csum_open);

  // segment sums travel with their beat: a sum formed here from the entering beat, byte by byte,
  // must come out of the delay line beside the same beat
  localparam int RING = 1 << $clog2(LONGEST - 1);

  typedef struct packed {
    logic                            valid;
    logic [SEGMENTS-1:0][CSUM_W-1:0] sum;
  } sum_tag_t;

  function automatic logic [CSUM_W-1:0] reference_sum(input logic [BEAT_W-1:0] data,
                                                      input logic end_segment,
                                                      input logic [SEG_COUNT_W-1:0] count,
                                                      input int segment);
    logic [CSUM_W:0] acc;
    int              bytes;
    bytes = SEG_BYTES;
    if (end_segment && (count != '0) && (int'(count) <= SEG_BYTES)) begin
      bytes = int'(count);
    end
    acc = '0;
    for (int i = 0; i < bytes; i++) begin
      logic [7:0] value;
      value = data[(segment*SEG_BYTES+i)*8+:8];
      acc = acc + ((i % 2 == 0) ? {1'b0, value, 8'h00} : {9'h000, value});
      acc = {1'b0, acc[CSUM_W-1:0]} + (CSUM_W + 1)'(acc[CSUM_W]);
    end
    return acc[CSUM_W-1:0];
  endfunction

  sum_tag_t [RING-1:0] sum_ring;
  sum_tag_t            sum_entered;
  sum_tag_t            sum_due;

  always_comb begin
    sum_entered.valid = beat_in.valid;
    for (int s = 0; s < SEGMENTS; s++) begin
      sum_entered.sum[s] = reference_sum(beat_in.data, beat_in.eop[s], beat_in.count[s], s);
    end
  end

  // a mode write restarts the delay line, so the compare waits one delay after it
  logic [STAMP_W-1:0] ahead_delay;
  logic [STAMP_W-1:0] clear_stamp;

  assign ahead_delay = latency - STAMP_W'(2);
  assign sum_due = sum_ring[(stamp_now-ahead_delay)%RING];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_stamp <= '0;
    end else if (pass_clear) begin
      clear_stamp <= stamp_now;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      sum_ring[stamp_now%RING] <= sum_entered;
    end
  end

  a_sum_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && !pass_clear && (stamp_now - clear_stamp > ahead_delay) |->
      ahead_valid == sum_due.valid && (!ahead_valid || ahead_sum == sum_due.sum));

endmodule

bind rpe_egress rpe_egress_checker #(
    .PASS_LATENCY(PASS_LATENCY)
) u_egress_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .pass_enable(pass_enable),
    .pass_clear(pass_clear),
    .resumed   (resumed),
    .pass_out  (pass_out),
    .pass_walk (pass_walk),
    .beat_in   (beat_in.beat),
    .lane_out  (lane_out),
    .line_valid(line_out.valid),
    .line_sop  (line_out.sop),
    .meta_valid(meta_valid_q),
    .push      (advance && line_out.valid),
    .tvalid    (m_axis_tvalid),
    .tready    (m_axis_tready),
    .tdata     (m_axis_tdata),
    .tsop      (m_axis_tsop),
    .teop      (m_axis_teop),
    .tcount    (m_axis_tcount),
    .terr      (m_axis_terr),
    .tport     (m_axis_tport),
    .ttrunc    (m_axis_ttrunc),
    .tmeta     (m_axis_tmeta),
    .tstatus   (m_axis_tstatus),
    .tl4       (m_axis_tl4),
    .tiplen    (m_axis_tiplen),
    .ahead_valid(ahead_valid),
    .ahead_sop(ahead_sop),
    .ahead_eop(ahead_eop),
    .ahead_sum(ahead_sum),
    .lane_start(lane_valid),
    .line_eop_valid(line_out.valid),
    .line_eop(line_out.eop),
    .csum_open(u_csum.packet_q.open),
    .csum_part(u_csum.packet_q.part),
    .csum_outer(u_csum.packet_q.outer),
    .csum_open_next(u_csum.packet_d.open),
    .csum_segs(u_csum.packet_q.segs),
    .csum_segs_next(u_csum.packet_d.segs),
    .csum_ends(u_csum.ends),
    .csum_end_q(u_csum.end_q)
);
