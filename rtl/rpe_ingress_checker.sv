module rpe_ingress_checker
  import rpe_pkg::*;
#(
    parameter int DEPTH     = rpe_pkg::DEFAULT_SKID_DEPTH,
    parameter int HOLD_WAIT = rpe_pkg::DEFAULT_HOLD_WAIT,
    parameter int LEVEL_W   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic s_axis_tready,

    input logic                            wr_en,
    input logic [  BEAT_W-1:0]             wr_data,
    input logic [SEGMENTS-1:0]             wr_sop,
    input logic [SEGMENTS-1:0]             wr_eop,
    input logic [SEGMENTS-1:0][PORT_W-1:0] wr_port,
    input logic                            close_en,
    input logic                            close_expired,
    input logic                            open,
    input logic                            rd_en,
    input logic                            rd_pop,
    input logic                            look_ahead,
    input logic [ LEVEL_W-1:0]             level,

    input logic                            beat_valid,
    input logic [  BEAT_W-1:0]             beat_data,
    input logic [SEGMENTS-1:0]             beat_sop,
    input logic [SEGMENTS-1:0]             beat_eop,
    input logic [SEGMENTS-1:0][PORT_W-1:0] beat_port,
    input logic [SEGMENTS-1:0]             beat_trunc,
    input logic [SEGMENTS-1:0]             admit,

    input head_t [SEGMENTS-1:0] head
);

  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);
  localparam logic [LEVEL_W-1:0] LEVEL_ONE = LEVEL_W'(1);
  localparam int SEG_W = SEG_BYTES * 8;
  localparam int TAG_BYTES = 8;
  localparam int QUEUE_W = $clog2(DEPTH + 2);
  localparam int QUEUE_SIZE = 1 << QUEUE_W;
  localparam int AGE_W = $clog2(HOLD_WAIT + 1);
  localparam logic [AGE_W-1:0] AGE_EXPIRE = AGE_W'(HOLD_WAIT);

  logic [SEGMENTS-1:0] head_valid;
  logic [SEGMENTS-1:0] head_whole;
  logic [SEGMENTS-1:0] head_full;
  logic [SEGMENTS-1:0] head_trunc;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      head_valid[s] = head[s].valid;
      head_whole[s] = head[s].whole;
      head_full[s]  = head[s].full;
      head_trunc[s] = head[s].trunc;
    end
  end

  // beat tag, framing that a closing end cannot change plus the first bytes of each segment
  typedef struct packed {
    logic [SEGMENTS-1:0]                  sop;
    logic [SEGMENTS-1:0][PORT_W-1:0]      port;
    logic [SEGMENTS-1:0][TAG_BYTES*8-1:0] bytes;
  } tag_t;

  function automatic tag_t make_tag(input logic [SEGMENTS-1:0] sop,
                                    input logic [SEGMENTS-1:0][PORT_W-1:0] port,
                                    input logic [BEAT_W-1:0] data);
    tag_t tag;
    tag.sop  = sop;
    tag.port = port;
    for (int s = 0; s < SEGMENTS; s++) begin
      tag.bytes[s] = data[s*SEG_W+:TAG_BYTES*8];
    end
    return tag;
  endfunction

  // shadow queue of the beats written to the fifo
  tag_t [QUEUE_SIZE-1:0] queue;
  logic [     QUEUE_W:0] queue_written;
  logic [     QUEUE_W:0] queue_left;
  logic [     QUEUE_W:0] queue_count;
  tag_t                  queue_front;
  tag_t                  leaving_tag;
  logic                  leaving;

  assign leaving     = advance && beat_valid;
  assign queue_count = queue_written - queue_left;
  assign queue_front = queue[queue_left[QUEUE_W-1:0]];
  assign leaving_tag = make_tag(beat_sop, beat_port, beat_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_written <= '0;
      queue_left    <= '0;
    end else begin
      if (wr_en) begin
        queue[queue_written[QUEUE_W-1:0]] <= make_tag(wr_sop, wr_port, wr_data);
        queue_written <= queue_written + 1'b1;
      end
      if (leaving) begin
        queue_left <= queue_left + 1'b1;
      end
    end
  end

  // packet state seen from the fifo write side
  logic             write_open;
  logic             write_open_next;
  logic [AGE_W-1:0] held_age;

  always_comb begin
    write_open_next = write_open;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (wr_sop[s]) begin
        write_open_next = 1'b1;
      end
      if (wr_eop[s]) begin
        write_open_next = 1'b0;
      end
    end
  end

  // cycles since the newest entry of an open packet was written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      held_age   <= '0;
    end else if (wr_en) begin
      write_open <= write_open_next;
      held_age   <= AGE_W'(write_open_next);
    end else if (close_en) begin
      write_open <= 1'b0;
      held_age   <= '0;
    end else if (held_age != '0 && held_age != AGE_EXPIRE) begin
      held_age <= held_age + 1'b1;
    end
  end

  // framing on the delay line entry
  logic in_packet;
  logic in_packet_next;
  logic framing_bad;

  always_comb begin
    in_packet_next = in_packet;
    framing_bad = 1'b0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (beat_sop[s]) begin
        framing_bad = framing_bad || in_packet_next;
        in_packet_next = 1'b1;
      end
      if (beat_eop[s]) begin
        framing_bad = framing_bad || !in_packet_next;
        in_packet_next = 1'b0;
      end
      if (beat_trunc[s] && !beat_eop[s]) begin
        framing_bad = 1'b1;
      end
    end
  end

  logic                pop_pending;
  logic [SEGMENTS-1:0] admit_d1;
  logic [SEGMENTS-1:0] admit_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_pending <= 1'b0;
      admit_d1    <= '0;
      admit_d2    <= '0;
      in_packet   <= 1'b0;
    end else if (advance) begin
      pop_pending <= rd_en && rd_pop;
      admit_d1    <= admit;
      admit_d2    <= admit_d1;
      if (beat_valid) begin
        in_packet <= in_packet_next;
      end
    end
  end

  // receive port
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_tready_run :
  assert property (@(posedge clk) (rst_n ##1 rst_n) |-> s_axis_tready);

  // fifo
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (level < LEVEL_FULL));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (level != '0));

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_FULL);

  a_open_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> (level != '0));

  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) close_en |-> open);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_en && rd_pop) |-> !(open && level == LEVEL_ONE));

  a_look_only_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_en && !rd_pop) |-> look_ahead);

  a_look_served :
  assert property (@(posedge clk) disable iff (!rst_n) (advance && look_ahead) |-> rd_en);

  // every written beat leaves once, in order
  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaving |-> (queue_count != '0) && (leaving_tag == queue_front));

  a_pop_to_beat :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (beat_valid == pop_pending));

  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n) leaving |-> !framing_bad);

  // admission beside the written start segments
  a_admit_start :
  assert property (@(posedge clk) disable iff (!rst_n) leaving |-> (admit == queue_front.sop));

  a_admit_only_leaving :
  assert property (@(posedge clk) disable iff (!rst_n) !leaving |-> (admit == '0));

  // hold wait
  a_open_tracks_writes :
  assert property (@(posedge clk) disable iff (!rst_n) open == write_open);

  a_hold_expires :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_age == AGE_EXPIRE) |-> (wr_en || close_en));

  a_hold_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_en && close_expired) |-> (held_age == AGE_EXPIRE) && !wr_en);

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_lane
    a_head_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance |-> (head_valid[s] == admit_d2[s]));

    a_head_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[s] |-> !(head_whole[s] && head_full[s]) && !(head_trunc[s] && head_whole[s]));

    c_head :
    cover property (@(posedge clk) disable iff (!rst_n) advance && head_valid[s]);
  end

  // a head past its window fills at least three segments, so a beat starts at most one in each
  // pair of segments
  for (genvar p = 0; p < PASS_LANES; p++) begin : g_pair
    a_one_full_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(&(head_valid[2*p+:2] & head_full[2*p+:2])));
  end

  // two in one beat start only in the first and the last segment
  localparam logic [SEGMENTS-1:0] FIRST_AND_LAST = SEGMENTS'(1) | (SEGMENTS'(1) << (SEGMENTS - 1));

  a_full_heads_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ($countones(head_valid & head_full) <= 1)
      || ((SEGMENTS > 2) && ((head_valid & head_full) == FIRST_AND_LAST)));

  c_look :
  cover property (@(posedge clk) disable iff (!rst_n) rd_en && !rd_pop);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == LEVEL_FULL);

  c_close :
  cover property (@(posedge clk) disable iff (!rst_n) close_en);

  c_expire :
  cover property (@(posedge clk) disable iff (!rst_n) close_en && close_expired);

endmodule

bind rpe_ingress rpe_ingress_checker #(
    .DEPTH    (SKID_DEPTH),
    .HOLD_WAIT(HOLD_WAIT)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .s_axis_tready(s_axis_tready),
    .wr_en        (wr_en),
    .wr_data      (wr_data),
    .wr_sop       (wr_sop),
    .wr_eop       (wr_eop),
    .wr_port      (wr_port),
    .close_en     (close_en),
    .close_expired(close_expired),
    .open         (open),
    .rd_en        (rd_en),
    .rd_pop       (rd_pop),
    .look_ahead   (look_ahead),
    .level        (level),
    .beat_valid   (beat.valid),
    .beat_data    (beat.data),
    .beat_sop     (beat.sop),
    .beat_eop     (beat.eop),
    .beat_port    (beat.port),
    .beat_trunc   (beat.trunc),
    .admit        (admit),
    .head         (heads)
);
