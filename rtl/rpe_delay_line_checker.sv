module rpe_delay_line_checker #(
    parameter int BANKS  = 1,
    parameter int BANK_W = 1,
    parameter int ADDR_W = 6,
    parameter int ROW_W  = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] data_bank,
    input logic [BANK_W-1:0] sum_bank,
    input logic              advance,
    input logic [ADDR_W-1:0] wr_ptr,
    input logic [ BANKS-1:0] data_write,
    input logic [ BANKS-1:0] data_read
);

  // a one-bank line still carries a one-bit select, which must stay at bank 0
  a_data_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(data_bank) < BANKS);

  a_sum_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sum_bank) < BANKS);

  // the macro enable copies follow advance and the write bank exactly
  logic [BANKS-1:0] write_expected;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      write_expected[b] = advance && ((BANKS == 1) || ((int'(wr_ptr) >> ROW_W) == b));
    end
  end

  a_read_enable_copy :
  assert property (@(posedge clk) disable iff (!rst_n) data_read == {BANKS{advance}});

  a_write_enable_copy :
  assert property (@(posedge clk) disable iff (!rst_n) data_write == write_expected);

endmodule

bind rpe_delay_line rpe_delay_line_checker #(
    .BANKS (BANKS),
    .BANK_W(BANK_W),
    .ADDR_W(ADDR_W),
    .ROW_W (ROW_W)
) u_delay_line_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .data_bank (data_bank_q),
    .sum_bank  (sum_bank_q),
    .advance   (advance),
    .wr_ptr    (wr_ptr),
    .data_write(data_write_q),
    .data_read (data_read_q)
);
