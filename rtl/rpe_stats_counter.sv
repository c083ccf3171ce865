module rpe_stats_counter #(
    parameter int INC_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [INC_W-1:0] increment,

    output logic [31:0] low,
    output logic [15:0] high,
    output logic        carry
);

  logic [32:0] low_sum;

  // the 48-bit add is split at bit 32 with a registered carry, and the true value is
  // {high + carry, low}
  assign low_sum = {1'b0, low} + 33'(increment);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      low   <= '0;
      high  <= '0;
      carry <= 1'b0;
    end else begin
      low   <= low_sum[31:0];
      high  <= high + 16'(carry);
      carry <= low_sum[32];
    end
  end

endmodule
