module rpe_par_capture_checker
  import rpe_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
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

  assign events = 2'(event_seen[0]) + 2'(event_seen[1]);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (error && irq_enable));

  a_overflow_needs_error :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> error);

  a_error_counted :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> count != '0);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (events == 2'd0) && (clear || !error) |=> !error && !overflow);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear && (events == 2'd0) |=> count == '0);

  // lane 0 is older, so it wins when both lanes report
  a_first_lane_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear || !error) && event_seen[0] |=>
      error && first_table == $past(
      report[0].table_id
  ) && first_stage == $past(
      report[0].stage
  ) && first_index == $past(
      report[0].index
  ));

  a_first_lane_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear || !error) && !event_seen[0] && event_seen[1] |=>
      error && first_table == $past(
      report[1].table_id
  ) && first_stage == $past(
      report[1].stage
  ) && first_index == $past(
      report[1].index
  ));

  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n) error && !clear |=> $stable(
      first_table
  ) && $stable(
      first_stage
  ) && $stable(
      first_index
  ));

  a_overflow_two :
  assert property (@(posedge clk) disable iff (!rst_n) events == 2'd2 |=> overflow);

  a_overflow_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      error && !clear && (events != 2'd0) |=> overflow);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && (count < COUNT_MAX - 1) |=> count == $past(
      count
  ) + COUNT_W'($past(
      events
  )));

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && (count >= COUNT_MAX - 1) && (events != 2'd0) |=> count == COUNT_MAX);

  c_two_reports :
  cover property (@(posedge clk) disable iff (!rst_n) events == 2'd2);

  c_clear_with_report :
  cover property (@(posedge clk) disable iff (!rst_n) clear && (events != 2'd0));

endmodule

bind rpe_par_capture rpe_par_capture_checker #(
    .COUNT_W(COUNT_W)
) u_par_capture_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .event_seen (event_seen),
    .report     (report),
    .error      (error),
    .overflow   (overflow),
    .first_table(first_table),
    .first_stage(first_stage),
    .first_index(first_index),
    .count      (count),
    .irq_enable (irq_enable),
    .irq        (irq)
);
