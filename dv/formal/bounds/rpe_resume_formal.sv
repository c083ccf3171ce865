module rpe_resume_formal
  import rpe_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  advance,
    input slot_t                 lane_0_slot,
    input slot_t                 lane_1_slot,
    input logic [    DEEP_W-1:0] deep_data,
    input logic [DEEP_LEN_W-1:0] deep_count,
    input logic                  deep_ended,
    input logic                  deep_trunc
);

  rpe_deep_if deep ();

  assign deep.data  = deep_data;
  assign deep.count = deep_count;
  assign deep.ended = deep_ended;
  assign deep.trunc = deep_trunc;

  slot_t resume;
  logic  busy;

  rpe_pass_handover dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .lane_0_slot(lane_0_slot),
      .lane_1_slot(lane_1_slot),
      .deep       (deep),
      .resume     (resume),
      .busy       (busy)
  );

endmodule
