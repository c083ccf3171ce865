module rpe_ingress
  import rpe_pkg::*;
#(
    parameter int SKID_DEPTH = rpe_pkg::DEFAULT_SKID_DEPTH,
    parameter int HOLD_WAIT  = rpe_pkg::DEFAULT_HOLD_WAIT
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // receive stream
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic [              BEAT_W-1:0] s_axis_tdata,
    input  logic [            SEGMENTS-1:0] s_axis_tsop,
    input  logic [            SEGMENTS-1:0] s_axis_teop,
    input  logic [SEGMENTS*SEG_COUNT_W-1:0] s_axis_tcount,
    input  logic [            SEGMENTS-1:0] s_axis_terr,
    input  logic [     SEGMENTS*PORT_W-1:0] s_axis_tport,

    rpe_beat_if.source   beat_out,
    rpe_head_if.source   head     [LANES],
    rpe_prof_if.ingress  prof,
    rpe_epoch_if.ingress epoch,
    rpe_deep_if.capture  deep     [PASS_LANES],

    output logic [SEGMENTS-1:0] admit,
    output logic                empty,

    output logic [31:0] rx_dropped,
    output logic [31:0] rx_truncated,
    output logic [31:0] rx_stray
);

  localparam int LEVEL_W = $clog2(SKID_DEPTH + 1);

  // fifo write
  logic                                        wr_en;
  logic        [  BEAT_W-1:0]                  wr_data;
  logic        [SEGMENTS-1:0]                  wr_sop;
  logic        [SEGMENTS-1:0]                  wr_eop;
  logic        [SEGMENTS-1:0][SEG_COUNT_W-1:0] wr_count;
  logic        [SEGMENTS-1:0]                  wr_mac_err;
  logic        [SEGMENTS-1:0][     PORT_W-1:0] wr_port;
  logic        [SEGMENTS-1:0]                  wr_trunc;
  logic                                        close_en;
  logic                                        close_expired;
  logic                                        open;
  logic                                        rx_idle;

  // fifo read
  logic                                        rd_en;
  logic                                        rd_pop;
  logic                                        look_ahead;
  logic        [  BEAT_W-1:0]                  rd_data;
  logic        [SEGMENTS-1:0]                  front_sop;
  logic        [SEGMENTS-1:0]                  front_eop;
  logic        [SEGMENTS-1:0][SEG_COUNT_W-1:0] front_count;
  logic        [SEGMENTS-1:0]                  front_mac_err;
  logic        [SEGMENTS-1:0][     PORT_W-1:0] front_port;
  logic        [SEGMENTS-1:0]                  front_trunc;
  logic                                        front_expired;
  logic        [ LEVEL_W-1:0]                  level;
  logic                                        full;

  // capture and lookup
  beat_t                                       beat;
  head_t       [SEGMENTS-1:0]                  heads;
  logic        [SEGMENTS-1:0][     PORT_W-1:0] lookup_port;
  logic                                        lookup_epoch;
  logic        [SEGMENTS-1:0]                  root_hit;
  root_entry_t [SEGMENTS-1:0]                  root_entry;
  logic                                        root_parity_err;
  logic                                        capture_busy;
  logic        [PASS_LANES-1:0]                deep_allocate;
  logic        [PASS_LANES-1:0][DEEP_IDX_W-1:0] deep_index;

  rpe_rx_normalise #(
      .HOLD_WAIT(HOLD_WAIT)
  ) u_normalise (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tsop  (s_axis_tsop),
      .s_axis_teop  (s_axis_teop),
      .s_axis_tcount(s_axis_tcount),
      .s_axis_terr  (s_axis_terr),
      .s_axis_tport (s_axis_tport),
      .fifo_full    (full),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .wr_sop       (wr_sop),
      .wr_eop       (wr_eop),
      .wr_count     (wr_count),
      .wr_mac_err   (wr_mac_err),
      .wr_port      (wr_port),
      .wr_trunc     (wr_trunc),
      .close_en     (close_en),
      .close_expired(close_expired),
      .open         (open),
      .idle         (rx_idle),
      .rx_dropped   (rx_dropped),
      .rx_truncated (rx_truncated),
      .rx_stray     (rx_stray)
  );

  rpe_skid_fifo #(
      .DEPTH(SKID_DEPTH)
  ) u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .wr_sop       (wr_sop),
      .wr_eop       (wr_eop),
      .wr_count     (wr_count),
      .wr_mac_err   (wr_mac_err),
      .wr_port      (wr_port),
      .wr_trunc     (wr_trunc),
      .close_en     (close_en),
      .close_expired(close_expired),
      .rd_en        (rd_en),
      .rd_pop       (rd_pop),
      .rd_data      (rd_data),
      .front_sop    (front_sop),
      .front_eop    (front_eop),
      .front_count  (front_count),
      .front_mac_err(front_mac_err),
      .front_port   (front_port),
      .front_trunc  (front_trunc),
      .front_expired(front_expired),
      .level        (level),
      .full         (full)
  );

  logic [ROOT_IDX_W-1:0] root_par_index;

  rpe_head_capture #(
      .LEVEL_W(LEVEL_W)
  ) u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .level          (level),
      .open           (open),
      .front_sop      (front_sop),
      .front_eop      (front_eop),
      .front_count    (front_count),
      .front_mac_err  (front_mac_err),
      .front_port     (front_port),
      .front_trunc    (front_trunc),
      .front_expired  (front_expired),
      .rd_en          (rd_en),
      .rd_pop         (rd_pop),
      .look_ahead     (look_ahead),
      .rd_data        (rd_data),
      .beat           (beat),
      .admit          (admit),
      .epoch_active   (epoch.active),
      .lookup_port    (lookup_port),
      .lookup_epoch   (lookup_epoch),
      .root_hit       (root_hit),
      .root_entry     (root_entry),
      .root_parity_err(root_parity_err),
      .root_par_index (root_par_index),
      .deep_allocate  (deep_allocate),
      .deep_index     (deep_index),
      .head           (heads),
      .busy           (capture_busy)
  );

  rpe_root_lookup u_root_lookup (
      .root      (prof.root),
      .epoch     (lookup_epoch),
      .port      (lookup_port),
      .hit       (root_hit),
      .entry     (root_entry),
      .parity_err(root_parity_err),
      .par_index (root_par_index)
  );

  // one deep capture per pair of segments
  for (genvar p = 0; p < PASS_LANES; p++) begin : g_deep
    rpe_deep_capture #(
        .HOLD_WAIT(HOLD_WAIT),
        .PAIR     (p)
    ) u_deep (
        .clk       (clk),
        .rst_n     (rst_n),
        .advance   (advance),
        .beat_valid(beat.valid),
        .beat_data (beat.data),
        .beat_sop  (beat.sop),
        .beat_eop  (beat.eop),
        .beat_count(beat.count),
        .beat_trunc(beat.trunc),
        .allocate  (deep_allocate[p]),
        .next_index(deep_index[p]),
        .deep      (deep[p])
    );
  end

  assign empty             = (level == '0) && rx_idle && !capture_busy;

  assign beat_out.beat     = beat;

  // head lanes by pair
  for (genvar p = 0; p < PASS_LANES; p++) begin : g_head
    localparam int EVEN = 2 * p;
    localparam int ODD = 2 * p + 1;

    assign head[EVEN].head = heads[EVEN];
    assign head[ODD].head  = heads[ODD];
  end

  assign epoch.admit       = admit;
  assign epoch.admit_epoch = epoch.active;

endmodule
