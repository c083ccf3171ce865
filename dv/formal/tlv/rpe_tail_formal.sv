module rpe_tail_formal
  import rpe_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          advance,
    input slot_t                         slot,
    input tlv_result_t [TLV_ENGINES-1:0] engine_result
);

  region_t      [TLV_ENGINES-1:0] engine_region;
  lane_out_t                      out;
  walk_report_t                   report;

  // extraction, merge and assembly are cut out, and only the regions handed to the engines are
  // checked
  rpe_lane_tail u_tail (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .slot         (slot),
      .engine_region(engine_region),
      .engine_result(engine_result),
      .out          (out),
      .report       (report)
  );

endmodule
