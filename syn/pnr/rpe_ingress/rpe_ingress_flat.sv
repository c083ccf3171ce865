// The flow reads the top module's ports as plain nets, so the interface ports of
// rpe_ingress are brought out here as flat ports for layout.
module rpe_ingress_flat
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic [              BEAT_W-1:0] s_axis_tdata,
    input  logic [            SEGMENTS-1:0] s_axis_tsop,
    input  logic [            SEGMENTS-1:0] s_axis_teop,
    input  logic [SEGMENTS*SEG_COUNT_W-1:0] s_axis_tcount,
    input  logic [            SEGMENTS-1:0] s_axis_terr,
    input  logic [     SEGMENTS*PORT_W-1:0] s_axis_tport,

    output beat_t                           beat_out,
    output head_t                           head_0,
    output head_t                           head_1,
    input  root_store_t [        ROOTS-1:0] prof_root,
    input  logic                            epoch_active,
    output logic        [     SEGMENTS-1:0] epoch_admit,
    output logic                            epoch_admit_epoch,

    output logic [SEGMENTS-1:0] admit,

    output logic [31:0] rx_dropped,
    output logic [31:0] rx_truncated,
    output logic [31:0] rx_stray
);

  rpe_beat_if  beat_if ();
  rpe_head_if  head_0_if ();
  rpe_head_if  head_1_if ();
  rpe_prof_if  prof_if ();
  rpe_epoch_if epoch_if ();

  assign beat_out          = beat_if.beat;
  assign head_0            = head_0_if.head;
  assign head_1            = head_1_if.head;
  assign prof_if.root      = prof_root;
  assign epoch_if.active   = epoch_active;
  assign epoch_admit       = epoch_if.admit;
  assign epoch_admit_epoch = epoch_if.admit_epoch;

  rpe_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tsop  (s_axis_tsop),
      .s_axis_teop  (s_axis_teop),
      .s_axis_tcount(s_axis_tcount),
      .s_axis_terr  (s_axis_terr),
      .s_axis_tport (s_axis_tport),
      .beat_out     (beat_if.source),
      .head_0       (head_0_if.source),
      .head_1       (head_1_if.source),
      .prof         (prof_if.ingress),
      .epoch        (epoch_if.ingress),
      .admit        (admit),
      .rx_dropped   (rx_dropped),
      .rx_truncated (rx_truncated),
      .rx_stray     (rx_stray)
  );

endmodule
