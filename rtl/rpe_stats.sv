/* verilator lint_off UNUSEDSIGNAL */
module rpe_stats
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    rpe_report_if.sink report_0,
    rpe_report_if.sink report_1,

    input logic [SEGMENTS-1:0] admit,
    input logic [SEGMENTS-1:0] tx_start,

    rpe_reg_if.block regs
);

  assign regs.wr_error = 1'b1;
  assign regs.rd_data = '0;
  assign regs.rd_error = 1'b1;

endmodule
