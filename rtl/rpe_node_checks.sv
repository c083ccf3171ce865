module rpe_node_checks
  import rpe_pkg::*;
#(
    parameter int PRODUCT_W = 13,
    parameter int LENGTH_W = 13,
    parameter int END_W = 14
) (
    input  logic [          3:0][PRODUCT_W-1:0] partial,
    input  logic                                saturate,
    input  logic                                len_enable,
    input  logic [          7:0]                min_len,
    input  logic [          7:0]                len_add,
    input  logic                                leaf,
    input  logic [          7:0]                flag_total,
    input  logic [ CURSOR_W-1:0]                cursor,
    input  logic [WIN_LEN_W-1:0]                win_len,
    input  logic                                whole,
    input  logic                                prof_parity,
    input  logic                                prof_config,
    input  logic                                min_fail,
    input  logic                                cond_fail,
    input  logic [          3:0]                cond_code_in,
    input  logic                                count_fail,
    input  logic                                encap_fail,
    input  logic                                lookup_parity,
    input  logic                                hit,
    input  logic                                limit_reached,
    input  logic                                action_parity,
    output logic [ LENGTH_W-1:0]                header_base,
    output logic [ LENGTH_W-1:0]                header_len,
    output logic [    END_W-1:0]                node_end,
    output logic                                passed,
    output logic                                proceed,
    output exc_e                                exc,
    output logic [          3:0]                cond_code,
    output logic                                parity
);

  logic [LENGTH_W-1:0] function_len;
  logic                length_short;
  logic                length_over;
  logic                end_fail;
  exc_e                bound_code;

  // length function sum, product and added length
  assign function_len = LENGTH_W'(partial[0]) + LENGTH_W'(partial[1]) + LENGTH_W'(partial[2]) +
      LENGTH_W'(partial[3]) + LENGTH_W'(len_add);
  assign length_over = len_enable && saturate;
  assign length_short = len_enable && !saturate && (function_len < LENGTH_W'(min_len));

  assign header_base = len_enable ? function_len : LENGTH_W'(min_len);
  assign header_len = header_base + LENGTH_W'(flag_total);
  assign node_end = END_W'(cursor) + END_W'(header_len);
  assign end_fail = length_over || (node_end > END_W'(win_len));

  assign bound_code = whole ? EXC_LENGTH : EXC_TRUNCATED;

  // first failing check wins
  always_comb begin
    passed    = 1'b0;
    proceed   = 1'b0;
    exc       = EXC_NONE;
    cond_code = 4'h0;
    parity    = 1'b0;
    if (prof_parity) begin
      exc    = EXC_PARITY;
      parity = 1'b1;
    end else if (prof_config) begin
      exc = EXC_CONFIG;
    end else if (min_fail) begin
      exc = bound_code;
    end else if (length_short) begin
      exc = EXC_LENGTH;
    end else if (end_fail) begin
      exc = bound_code;
    end else if (cond_fail) begin
      exc       = EXC_CONDITION;
      cond_code = cond_code_in;
    end else if (count_fail) begin
      exc = EXC_COUNTER_LIMIT;
    end else if (encap_fail) begin
      exc = EXC_ENCAP_LIMIT;
    end else begin
      passed = 1'b1;
      if (leaf) begin
        exc = EXC_NONE;
      end else if (lookup_parity) begin
        exc    = EXC_PARITY;
        parity = 1'b1;
      end else if (!hit) begin
        exc = EXC_NO_TRANSITION;
      end else if (limit_reached) begin
        exc = EXC_HEADER_LIMIT;
      end else if (action_parity) begin
        exc    = EXC_PARITY;
        parity = 1'b1;
      end else begin
        proceed = 1'b1;
      end
    end
  end

endmodule
