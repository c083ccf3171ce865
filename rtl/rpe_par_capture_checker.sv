module rpe_par_capture_checker
  import rpe_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear_error,
    input logic                          clear_overflow,
    input logic                          clear_count,
    input logic        [      LANES-1:0] event_seen,
    input par_report_t [      LANES-1:0] report,
    input logic                          error,
    input logic                          overflow,
    input table_e                        first_table,
    input logic        [    STAGE_W-1:0] first_stage,
    input logic        [TABLE_IDX_W-1:0] first_index,
    input logic        [    COUNT_W-1:0] count,
    input logic                          irq_enable,
    input logic                          irq
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int EVENTS_W = 4;

  logic [EVENTS_W-1:0] events;
  logic                error_kept;
  logic                error_next;
  logic                overflow_next;

  // each clear acts first, then the reports of the same cycle
  assign events = EVENTS_W'($countones(event_seen));
  assign error_kept = error && !clear_error;
  assign error_next = error_kept || (events != '0);
  assign overflow_next = (overflow && !clear_overflow) || (error_kept && (events != '0)) ||
      (events >= EVENTS_W'(2));

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((error || overflow) && irq_enable));

  a_error :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> error == $past(error_next));

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> overflow == $past(overflow_next));

  a_cleared_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_error && (events == '0) |=>
      (first_table == TBL_MATCH) && (first_stage == '0) && (first_index == '0));

  // the lowest lane that reports is the older and wins
  for (genvar lane = 0; lane < LANES; lane++) begin : g_first
    logic lower_seen;

    if (lane == 0) begin : g_none
      assign lower_seen = 1'b0;
    end else begin : g_lower
      assign lower_seen = |event_seen[lane-1:0];
    end

    a_first_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        !error_kept && !lower_seen && event_seen[lane] |=>
        error && first_table == $past(
        report[lane].table_id
    ) && first_stage == $past(
        report[lane].stage
    ) && first_index == $past(
        report[lane].index
    ));
  end

  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n) error_kept |=> $stable(
      first_table
  ) && $stable(
      first_stage
  ) && $stable(
      first_index
  ));

  // PAR_COUNT is cleared by its own write only
  a_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_count |=> count == COUNT_W'($past(
      events
  )));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_count && (count < COUNT_MAX - 1) |=> count == $past(
      count
  ) + COUNT_W'($past(
      events
  )));

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_count && (count >= COUNT_MAX - 1) && (events != '0) |=> count == COUNT_MAX);

  c_two_reports :
  cover property (@(posedge clk) disable iff (!rst_n) events >= EVENTS_W'(2));

  c_clear_error_with_report :
  cover property (@(posedge clk) disable iff (!rst_n) clear_error && (events != '0));

  c_clear_overflow_with_report :
  cover property (@(posedge clk) disable iff (!rst_n)
      clear_overflow && !clear_error && error && (events != '0));

  c_clear_count_with_report :
  cover property (@(posedge clk) disable iff (!rst_n) clear_count && (events != '0));

  c_overflow_alone :
  cover property (@(posedge clk) disable iff (!rst_n) overflow && !error && irq);

endmodule

bind rpe_par_capture rpe_par_capture_checker #(
    .COUNT_W(COUNT_W)
) u_par_capture_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_error   (clear_error),
    .clear_overflow(clear_overflow),
    .clear_count   (clear_count),
    .event_seen    (event_seen),
    .report        (par),
    .error         (error),
    .overflow      (overflow),
    .first_table   (first_table),
    .first_stage   (first_stage),
    .first_index   (first_index),
    .count         (count),
    .irq_enable    (irq_enable),
    .irq           (irq)
);
