module rpe_node_ops
  import rpe_pkg::*;
#(
    parameter int SPAN  = VIEW_BYTES,
    parameter int STAGE = 0
) (
    input  logic      [       SPAN-1:0][          7:0] view,
    input  logic      [            7:0]                min_len,
    input  cond_t     [ CONDITIONS-1:0]                cond,
    input  count_op_e                                  count_op,
    input  logic      [            1:0]                count_idx,
    input  logic                                       encap,
    input  logic      [   CURSOR_W-1:0]                cursor,
    input  logic      [  WIN_LEN_W-1:0]                win_len,
    input  logic      [    DEPTH_W-1:0]                depth,
    input  logic      [    DEPTH_W-1:0]                encap_limit,
    input  logic      [HDR_COUNT_W-1:0]                hdr_count,
    input  logic      [HDR_COUNT_W-1:0]                header_limit,
    input  logic      [   COUNTERS-1:0][COUNTER_W-1:0] count,
    input  logic      [   COUNTERS-1:0][COUNTER_W-1:0] count_limit,
    output logic                                       min_fail,
    output logic                                       cond_fail,
    output logic      [            3:0]                cond_code,
    output logic      [   COUNTERS-1:0][COUNTER_W-1:0] count_next,
    output logic                                       count_fail,
    output logic      [    DEPTH_W-1:0]                depth_next,
    output logic                                       encap_fail,
    output logic                                       limit_reached
);

  localparam logic [COUNTER_W-1:0] COUNT_MAX = '1;

  logic [CURSOR_W:0] min_end;
  logic [CONDITIONS-1:0][15:0] cond_field;
  logic [CONDITIONS-1:0] cond_pass;
  logic [COUNTER_W-1:0] count_value;
  logic [COUNTER_W-1:0] count_result;
  logic [DEPTH_W:0] depth_raised;
  logic [DEPTH_W:0] depth_allowed;
  logic [HDR_COUNT_W:0] headers_after;
  logic [HDR_COUNT_W:0] headers_allowed;

  // minimum bound
  assign min_end  = {1'b0, cursor} + (CURSOR_W + 1)'(min_len);
  assign min_fail = min_end > (CURSOR_W + 1)'(win_len);

  // conditions, big-endian fields
  always_comb begin
    for (int k = 0; k < CONDITIONS; k++) begin
      cond_field[k] = {view[int'(cond[k].offset)], view[int'(cond[k].offset)+1]};
      cond_pass[k]  = !cond[k].enable ||
          (((cond_field[k] & cond[k].mask) == cond[k].value) != cond[k].negate);
    end
  end

  always_comb begin
    cond_fail = 1'b0;
    cond_code = 4'h0;
    for (int k = CONDITIONS - 1; k >= 0; k--) begin
      if (!cond_pass[k]) begin
        cond_fail = 1'b1;
        cond_code = cond[k].code;
      end
    end
  end

  // counter operation
  assign count_value = count[count_idx];

  always_comb begin
    count_result = count_value;
    count_fail   = 1'b0;
    unique case (count_op)
      COUNT_INCREMENT: begin
        count_result = (count_value == COUNT_MAX) ? COUNT_MAX : count_value + 1'b1;
        count_fail   = count_result > count_limit[count_idx];
      end
      COUNT_DECREMENT: count_result = (count_value == '0) ? '0 : count_value - 1'b1;
      COUNT_CLEAR: count_result = '0;
      default: count_result = count_value;
    endcase
  end

  always_comb begin
    count_next = count;
    count_next[count_idx] = count_result;
  end

  // encapsulation, a limit of 3 means 2
  assign depth_raised = {1'b0, depth} + (DEPTH_W + 1)'(encap);
  assign depth_allowed = (encap_limit > DEPTH_W'(MAX_DEPTH)) ? (DEPTH_W + 1)'(MAX_DEPTH) :
      (DEPTH_W + 1)'(encap_limit);
  assign encap_fail = encap && (depth_raised > depth_allowed);
  assign depth_next = depth_raised[DEPTH_W-1:0];

  // header limit, 0 and values above the stage count mean the stage count
  assign headers_after = {1'b0, hdr_count} + 1'b1;
  assign headers_allowed = (header_limit == '0 || header_limit > HDR_COUNT_W'(STAGES)) ?
      (HDR_COUNT_W + 1)'(STAGES) : {1'b0, header_limit};
  assign limit_reached = (headers_after >= headers_allowed) || (STAGE == STAGES - 1);

endmodule
