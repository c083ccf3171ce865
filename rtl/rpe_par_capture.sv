module rpe_par_capture
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    rpe_report_if.sink report[LANES],

    rpe_reg_if.block regs,

    output logic irq
);

  localparam logic [REG_WORD_W-1:0] WORD_PAR_STATUS = REG_PAR_STATUS[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_PAR_COUNT = REG_PAR_COUNT[11:2];
  localparam int COUNT_W = 32;
  localparam int EVENTS_W = $clog2(LANES + 1);

  par_report_t [      LANES-1:0] par;
  logic        [      LANES-1:0] event_seen;
  logic                          clear_error;
  logic                          clear_overflow;
  logic                          clear_count;

  logic                          error;
  logic                          overflow;
  table_e                        first_table;
  logic        [    STAGE_W-1:0] first_stage;
  logic        [TABLE_IDX_W-1:0] first_index;
  logic        [    COUNT_W-1:0] count;
  logic                          irq_enable;

  logic                          error_base;
  logic                          overflow_base;
  logic        [    COUNT_W-1:0] count_base;
  logic        [   EVENTS_W-1:0] events;
  logic                          several;
  /* verilator lint_off UNUSEDSIGNAL */
  // the lowest report seen, whose valid bit is already in event_seen
  par_report_t                   first_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      COUNT_W:0] count_sum;

  // reports of this cycle, a lower lane is the older
  for (genvar s = 0; s < LANES; s++) begin : g_report
    assign par[s] = report[s].report.par;
    assign event_seen[s] = advance && report[s].report.valid && par[s].valid;
  end

  always_comb begin
    events = '0;
    first_par = '0;
    for (int s = LANES - 1; s >= 0; s--) begin
      events = events + EVENTS_W'(event_seen[s]);
      if (event_seen[s]) begin
        first_par = par[s];
      end
    end
  end

  assign several = (events > EVENTS_W'(1));

  // clears act ahead of the reports of their own cycle
  assign clear_error = regs.wr_en && (regs.wr_word == WORD_PAR_STATUS) && regs.wr_data[0];
  assign clear_overflow = regs.wr_en && (regs.wr_word == WORD_PAR_STATUS) && regs.wr_data[1];
  assign clear_count = regs.wr_en && (regs.wr_word == WORD_PAR_COUNT);
  assign error_base = error && !clear_error;
  assign overflow_base = overflow && !clear_overflow;
  assign count_base = clear_count ? '0 : count;
  assign count_sum = {1'b0, count_base} + (COUNT_W + 1)'(events);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error       <= 1'b0;
      overflow    <= 1'b0;
      first_table <= TBL_MATCH;
      first_stage <= '0;
      first_index <= '0;
      count       <= '0;
      irq_enable  <= 1'b0;
    end else begin
      error <= error_base || (|event_seen);
      overflow <= overflow_base || (error_base && (|event_seen)) || several;
      if (clear_error) begin
        first_table <= TBL_MATCH;
        first_stage <= '0;
        first_index <= '0;
      end
      if (!error_base && (|event_seen)) begin
        first_table <= first_par.table_id;
        first_stage <= first_par.stage;
        first_index <= first_par.index;
      end
      count <= count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];
      if (regs.wr_en && (regs.wr_word == WORD_IRQ_ENABLE)) begin
        irq_enable <= regs.wr_data[0];
      end
    end
  end

  assign irq = (error || overflow) && irq_enable;

  // register port
  assign regs.wr_error = (regs.wr_word != WORD_PAR_STATUS) && (regs.wr_word != WORD_IRQ_ENABLE) &&
      (regs.wr_word != WORD_PAR_COUNT);

  always_comb begin
    regs.rd_data  = '0;
    regs.rd_error = 1'b0;
    unique case (regs.rd_word)
      WORD_PAR_STATUS: begin
        regs.rd_data[0]     = error;
        regs.rd_data[1]     = overflow;
        regs.rd_data[7:4]   = first_table;
        regs.rd_data[11:8]  = first_stage;
        regs.rd_data[20:16] = 5'(first_index);
      end
      WORD_IRQ_ENABLE: regs.rd_data = {31'd0, irq_enable};
      WORD_PAR_COUNT: regs.rd_data = count;
      default: regs.rd_error = 1'b1;
    endcase
  end

endmodule
