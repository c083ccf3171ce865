module rpe_node_checks
  import rpe_pkg::*;
#(
    parameter int PRODUCT_W  = 13,
    parameter int FLAG_SUM_W = 8,
    parameter int SUM_W      = 15
) (
    input  logic [          3:0][ PRODUCT_W-1:0]                 partial,
    input  logic                                                 saturate,
    input  logic                                                 len_enable,
    input  logic [          1:0][FLAG_SUM_W-1:0]                 flag_total,
    input  logic [    RULES-1:0][           1:0][FLAG_SUM_W-1:0] flag_offset,
    input  logic [    SUM_W-1:0]                                 base_add,
    input  logic [    SUM_W-1:0]                                 start,
    input  logic [    SUM_W-1:0]                                 end_bias,
    input  logic [    SUM_W-1:0]                                 short_bias,
    input  logic [    SUM_W-1:0]                                 region_bias,
    input  logic [    SUM_W-1:0]                                 open_bias,
    input  logic                                                 leaf,
    input  logic                                                 whole,
    input  logic                                                 prof_parity,
    input  logic                                                 prof_config,
    input  logic                                                 min_fail,
    input  logic                                                 valid_fail,
    input  logic                                                 cond_fail,
    input  logic [          3:0]                                 cond_code_in,
    input  logic                                                 count_fail,
    input  logic                                                 encap_fail,
    input  logic                                                 lookup_parity,
    input  logic                                                 hit,
    input  logic                                                 limit_reached,
    input  logic                                                 action_parity,
    output logic [WIN_LEN_W-1:0]                                 header_len,
    output logic [ CURSOR_W-1:0]                                 node_end,
    output logic [    RULES-1:0][  CURSOR_W-1:0]                 field_start,
    output logic                                                 region_open,
    output logic [WIN_LEN_W-1:0]                                 region_len,
    output logic                                                 passed,
    output logic                                                 proceed,
    output exc_e                                                 exc,
    output logic [          3:0]                                 cond_code,
    output logic                                                 parity,
    output logic                                                 truncated
);

  logic [SUM_W-1:0] short_margin;
  logic [SUM_W-1:0] end_margin;
  logic [SUM_W-1:0] open_margin;
  logic             length_short;
  logic             end_fail;
  logic             node_ok;
  exc_e             bound_code;

  function automatic logic [1:0][SUM_W-1:0] add3(
      input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b, input logic [SUM_W-1:0] c);
    add3[0] = a ^ b ^ c;
    add3[1] = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // product, carry-save pair and one more term in four 3:2 levels and one carry-propagate add,
  // shared by every length below
  function automatic logic [SUM_W-1:0] length_sum(input logic [3:0][PRODUCT_W-1:0] product,
                                                  input logic [1:0][FLAG_SUM_W-1:0] pair,
                                                  input logic [SUM_W-1:0] term);
    logic [1:0][SUM_W-1:0] first;
    logic [1:0][SUM_W-1:0] second;
    logic [1:0][SUM_W-1:0] third;
    logic [1:0][SUM_W-1:0] fourth;
    logic [1:0][SUM_W-1:0] fifth;
    first  = add3(SUM_W'(product[0]), SUM_W'(product[1]), SUM_W'(product[2]));
    second = add3(SUM_W'(product[3]), SUM_W'(pair[0]), SUM_W'(pair[1]));
    third  = add3(first[0], first[1], second[0]);
    fourth = add3(third[0], third[1], second[1]);
    fifth  = add3(fourth[0], fourth[1], term);
    return fifth[0] + fifth[1];
  endfunction

  // length function against the minimum
  assign short_margin = length_sum(partial, '0, short_bias);
  assign length_short = len_enable && !saturate && short_margin[SUM_W-1];

  // header bound, end minus window length minus one
  assign end_margin = length_sum(partial, flag_total, end_bias);
  assign end_fail = saturate || !end_margin[SUM_W-1];

  // lengths and offsets below are used only for a node that passed, whose end lies inside the
  // window, so their low bits are exact
  assign header_len = WIN_LEN_W'(length_sum(partial, flag_total, base_add));
  assign node_end = CURSOR_W'(length_sum(partial, flag_total, start));

  always_comb begin
    for (int r = 0; r < RULES; r++) begin
      field_start[r] = CURSOR_W'(length_sum(partial, flag_offset[r], start));
    end
  end

  // tlv region, open when its offset is below the header length
  assign open_margin = length_sum(partial, flag_total, open_bias);
  assign region_open = !open_margin[SUM_W-1];
  assign region_len = WIN_LEN_W'(length_sum(partial, flag_total, region_bias));

  assign bound_code = whole ? EXC_LENGTH : EXC_TRUNCATED;

  // truncation code from the minimum or header bound, with no earlier check failing
  assign truncated = !prof_parity && !prof_config && !whole &&
      (min_fail || (!length_short && end_fail));

  // checks resolved in cycle 2
  assign node_ok = !prof_parity && !prof_config && !min_fail && !valid_fail && !cond_fail &&
      !count_fail && !encap_fail;
  assign passed = node_ok && !length_short && !end_fail;
  assign proceed = passed && !leaf && !lookup_parity && hit && !limit_reached && !action_parity;

  // first failing check wins
  always_comb begin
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
    end else if (valid_fail) begin
      exc = EXC_VALIDATION;
    end else if (cond_fail) begin
      exc       = EXC_CONDITION;
      cond_code = cond_code_in;
    end else if (count_fail) begin
      exc = EXC_COUNTER_LIMIT;
    end else if (encap_fail) begin
      exc = EXC_ENCAP_LIMIT;
    end else if (leaf) begin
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
    end
  end

endmodule
