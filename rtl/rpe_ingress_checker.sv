module rpe_ingress_checker
  import rpe_pkg::*;
#(
    parameter int DEPTH   = rpe_pkg::DEFAULT_SKID_DEPTH,
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic s_axis_tready,

    input logic               wr_en,
    input logic               close_en,
    input logic               open,
    input logic               rd_en,
    input logic               rd_pop,
    input logic               look_ahead,
    input logic [LEVEL_W-1:0] level,

    input logic                beat_valid,
    input logic [SEGMENTS-1:0] beat_sop,
    input logic [SEGMENTS-1:0] beat_eop,
    input logic [SEGMENTS-1:0] beat_trunc,
    input logic [SEGMENTS-1:0] admit,

    input logic [SEGMENTS-1:0] head_valid,
    input logic [SEGMENTS-1:0] head_whole,
    input logic [SEGMENTS-1:0] head_full,
    input logic [SEGMENTS-1:0] head_trunc
);

  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);
  localparam logic [LEVEL_W-1:0] LEVEL_ONE = LEVEL_W'(1);

  // reference state for the stream properties
  logic                pop_pending;
  logic [SEGMENTS-1:0] admit_d1;
  logic [SEGMENTS-1:0] admit_d2;
  logic                in_packet;
  logic                in_packet_next;
  logic                framing_bad;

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

  // one start and one end per packet on the delay line entry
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

  a_read_advance :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> advance);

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

  // delay line entry and admission
  a_pop_to_beat :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (beat_valid == pop_pending));

  a_bubble_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !beat_valid |-> (beat_sop == '0 && beat_eop == '0));

  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n) (advance && beat_valid) |-> !framing_bad);

  a_admit_advance :
  assert property (@(posedge clk) disable iff (!rst_n) (admit != '0) |-> advance);

  a_admit_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> (admit == (beat_valid ? beat_sop : '0)));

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

  c_look :
  cover property (@(posedge clk) disable iff (!rst_n) rd_en && !rd_pop);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == LEVEL_FULL);

  c_close :
  cover property (@(posedge clk) disable iff (!rst_n) close_en);

endmodule

bind rpe_ingress rpe_ingress_checker #(
    .DEPTH(SKID_DEPTH)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .s_axis_tready(s_axis_tready),
    .wr_en        (wr_en),
    .close_en     (close_en),
    .open         (open),
    .rd_en        (rd_en),
    .rd_pop       (rd_pop),
    .look_ahead   (look_ahead),
    .level        (level),
    .beat_valid   (beat.valid),
    .beat_sop     (beat.sop),
    .beat_eop     (beat.eop),
    .beat_trunc   (beat.trunc),
    .admit        (admit),
    .head_valid   ({head[1].valid, head[0].valid}),
    .head_whole   ({head[1].whole, head[0].whole}),
    .head_full    ({head[1].full, head[0].full}),
    .head_trunc   ({head[1].trunc, head[0].trunc})
);
