module rpe_hash_check
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  hash_store_t [HASH_PROFILES-1:0] next,
    output logic        [HASH_PROFILES-1:0] good
);

  // the check runs on the value each profile takes at the next edge, so the good bit changes
  // at the same edge as the entry and a walk never pairs a new entry with an old result
  logic [HASH_PROFILES-1:0] parity_ok;
  logic [HASH_PROFILES-1:0] copies_ok;
  logic [HASH_PROFILES-1:0] good_next;

  always_comb begin
    for (int i = 0; i < HASH_PROFILES; i++) begin
      parity_ok[i] = (^next[i].entry) == next[i].tag.parity;
      copies_ok[i] = next[i].tag.member == next[i].tag.member_check;
      good_next[i] = parity_ok[i] && copies_ok[i];
    end
  end

  // a cleared entry has even parity and equal copies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good <= '1;
    end else begin
      good <= good_next;
    end
  end

endmodule
