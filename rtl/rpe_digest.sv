/* verilator lint_off UNUSEDSIGNAL */
module rpe_digest
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpe_reg_if.block regs,

    input  logic idle_epoch,
    input  logic image_change,
    output logic busy,

    output logic         [    STAGE_W-1:0] rd_stage,
    output logic         [ENTRY_IDX_W-1:0] rd_index,
    input  match_store_t                   rd_store,
    input  root_store_t  [      ROOTS-1:0] root,
    input  flag_store_t  [FLAG_PROFILES-1:0] flag,
    input  tlv_store_t   [ TLV_PROFILES-1:0] tlv
);

  assign busy = 1'b0;
  assign rd_stage = '0;
  assign rd_index = '0;
  assign regs.wr_error = 1'b1;
  assign regs.rd_data = '0;
  assign regs.rd_error = 1'b1;

endmodule
