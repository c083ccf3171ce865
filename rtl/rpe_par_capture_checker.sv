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
    input logic        [   SEGMENTS-1:0] event_seen,
    input par_report_t [   SEGMENTS-1:0] report,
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

  logic [1:0] events;
  logic       error_kept;
  logic       error_next;
  logic       overflow_next;

  // each clear acts first, then the reports of the same cycle
  assign events = 2'(event_seen[0]) + 2'(event_seen[1]);
  assign error_kept = error && !clear_error;
  assign error_next = error_kept || (events != 2'd0);
  assign overflow_next = (overflow && !clear_overflow) || (error_kept && (events != 2'd0)) ||
      (events == 2'd2);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((error || overflow) && irq_enable));

  a_error :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> error == $past(error_next));

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> overflow == $past(overflow_next));

  a_cleared_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_error && (events == 2'd0) |=>
      (first_table == TBL_MATCH) && (first_stage == '0) && (first_index == '0));

  // lane 0 is older, so it wins when both lanes report
  a_first_lane_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !error_kept && event_seen[0] |=>
      error && first_table == $past(
      report[0].table_id
  ) && first_stage == $past(
      report[0].stage
  ) && first_index == $past(
      report[0].index
  ));

  a_first_lane_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !error_kept && !event_seen[0] && event_seen[1] |=>
      error && first_table == $past(
      report[1].table_id
  ) && first_stage == $past(
      report[1].stage
  ) && first_index == $past(
      report[1].index
  ));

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
      !clear_count && (count >= COUNT_MAX - 1) && (events != 2'd0) |=> count == COUNT_MAX);

  c_two_reports :
  cover property (@(posedge clk) disable iff (!rst_n) events == 2'd2);

  c_clear_error_with_report :
  cover property (@(posedge clk) disable iff (!rst_n) clear_error && (events != 2'd0));

  c_clear_overflow_with_report :
  cover property (@(posedge clk) disable iff (!rst_n)
      clear_overflow && !clear_error && error && (events != 2'd0));

  c_clear_count_with_report :
  cover property (@(posedge clk) disable iff (!rst_n) clear_count && (events != 2'd0));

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
    .report        (report),
    .error         (error),
    .overflow      (overflow),
    .first_table   (first_table),
    .first_stage   (first_stage),
    .first_index   (first_index),
    .count         (count),
    .irq_enable    (irq_enable),
    .irq           (irq)
);
