module rpe_toeplitz_checker
  import rpe_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              advance,
    input logic              prof_valid,
    input logic              hash_valid,
    input logic [HASH_W-1:0] hash
);

  // profile shadow, one entry per unstalled cycle
  logic [1:0] shadow_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else if (advance) begin
      shadow_valid <= {shadow_valid[0], prof_valid};
    end
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hash_valid == shadow_valid[1]);

  a_zero_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !hash_valid |-> (hash == '0));

  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(
      hash_valid
  ) && $stable(
      hash
  ));

endmodule

bind rpe_toeplitz rpe_toeplitz_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .prof_valid(prof_valid),
    .hash_valid(hash_valid),
    .hash      (hash)
);
