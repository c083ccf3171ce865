/* verilator lint_off UNUSEDSIGNAL */
module rpe_par_capture
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    rpe_report_if.sink report_0,
    rpe_report_if.sink report_1,

    rpe_reg_if.block regs,

    output logic irq
);

  localparam logic [REG_WORD_W-1:0] WORD_PAR_STATUS = REG_PAR_STATUS[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];

  logic sticky;
  logic irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky     <= 1'b0;
      irq_enable <= 1'b0;
    end else begin
      if (regs.wr_en && (regs.wr_word == WORD_PAR_STATUS) && regs.wr_data[0]) begin
        sticky <= 1'b0;
      end
      if (regs.wr_en && (regs.wr_word == WORD_IRQ_ENABLE)) begin
        irq_enable <= regs.wr_data[0];
      end
    end
  end

  assign irq = sticky && irq_enable;

  assign regs.wr_error = (regs.wr_word != WORD_PAR_STATUS) && (regs.wr_word != WORD_IRQ_ENABLE);

  always_comb begin
    regs.rd_data  = '0;
    regs.rd_error = 1'b0;
    unique case (regs.rd_word)
      WORD_PAR_STATUS: regs.rd_data = {31'd0, sticky};
      WORD_IRQ_ENABLE: regs.rd_data = {31'd0, irq_enable};
      default: regs.rd_error = 1'b1;
    endcase
  end

endmodule
