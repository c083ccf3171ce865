module rpe_delay_line_checker #(
    parameter int BANKS  = 1,
    parameter int BANK_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] data_bank,
    input logic [BANK_W-1:0] sum_bank
);

  // a one-bank line still carries a one-bit select, which must stay at bank 0
  a_data_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(data_bank) < BANKS);

  a_sum_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sum_bank) < BANKS);

endmodule

bind rpe_delay_line rpe_delay_line_checker #(
    .BANKS (BANKS),
    .BANK_W(BANK_W)
) u_delay_line_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .data_bank(data_bank_q),
    .sum_bank (sum_bank_q)
);
