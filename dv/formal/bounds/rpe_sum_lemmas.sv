module rpe_sum_lemmas
  import rpe_pkg::*;
#(
    parameter int PRODUCT_W  = 13,
    parameter int FLAG_SUM_W = 8,
    parameter int SUM_W      = 15
) (
    input logic [      3:0][ PRODUCT_W-1:0] partial,
    input logic [      1:0][FLAG_SUM_W-1:0] flag_total,
    input logic [  SUM_W-1:0]               base_add,
    input logic [  SUM_W-1:0]               start,
    input logic [  SUM_W-1:0]               end_bias,
    input logic [  SUM_W-1:0]               short_bias,
    input logic [  SUM_W-1:0]               region_bias,
    input logic [  SUM_W-1:0]               open_bias,
    input logic [  SUM_W-1:0]               short_margin,
    input logic [  SUM_W-1:0]               end_margin,
    input logic [  SUM_W-1:0]               open_margin,
    input logic [WIN_LEN_W-1:0]             header_len,
    input logic [ CURSOR_W-1:0]             node_end,
    input logic [WIN_LEN_W-1:0]             region_len
);

  // the same sums added in plain order
  function automatic logic [SUM_W-1:0] plain_sum(logic [3:0][PRODUCT_W-1:0] product,
                                                 logic [1:0][FLAG_SUM_W-1:0] pair,
                                                 logic [SUM_W-1:0] term);
    plain_sum = term + SUM_W'(pair[0]) + SUM_W'(pair[1]);
    for (int k = 0; k < 4; k++) plain_sum = plain_sum + SUM_W'(product[k]);
  endfunction

  logic sums_held;

  assign sums_held = short_margin == plain_sum(partial, '0, short_bias) &&
      end_margin == plain_sum(partial, flag_total, end_bias) &&
      open_margin == plain_sum(partial, flag_total, open_bias) &&
      header_len == WIN_LEN_W'(plain_sum(partial, flag_total, base_add)) &&
      node_end == CURSOR_W'(plain_sum(partial, flag_total, start)) &&
      region_len == WIN_LEN_W'(plain_sum(partial, flag_total, region_bias));

  // the carry-save sums of the node checks equal plain sums for every input. the header checks
  // cut these sums free and take this in their place
  always_comb begin
`ifdef RPE_PROVE_SUMS
    assert (sums_held);
`else
    assume (sums_held);
`endif
  end

endmodule

bind rpe_node_checks rpe_sum_lemmas #(
    .PRODUCT_W (PRODUCT_W),
    .FLAG_SUM_W(FLAG_SUM_W),
    .SUM_W     (SUM_W)
) u_sum_lemmas (
    .*
);
