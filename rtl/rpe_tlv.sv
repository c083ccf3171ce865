/* verilator lint_off UNUSEDSIGNAL */
module rpe_tlv
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic      [WINDOW_W-1:0] window,
    input region_t                  region,
    input tlv_prof_t                prof,

    output tlv_result_t             result,
    output logic [REGION_BYTES-1:0] starts
);

  assign result = '0;
  assign starts = '0;

endmodule
