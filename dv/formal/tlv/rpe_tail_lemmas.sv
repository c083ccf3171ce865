module rpe_tail_lemmas
  import rpe_pkg::*;
  import rpe_formal_pkg::*;
(
    input slot_t                         slot,
    input region_t [TLV_ENGINES-1:0]     engine_region
);

  // the slot leaves the last stage as every stage leaves it, and each engine then gets a region
  // of 1 to TLV_REGION_BYTES bytes, which is the engine's contract
  always_comb begin
    if (slot.valid) assume (slot_held(slot));
    for (int e = 0; e < TLV_ENGINES; e++) begin
      if (engine_region[e].valid) begin
        assert (engine_region[e].length >= 9'd1);
        assert (engine_region[e].length <= 9'(TLV_REGION_BYTES));
      end
    end
  end

endmodule

bind rpe_lane_tail rpe_tail_lemmas u_tail_lemmas (
    .slot         (slot),
    .engine_region(engine_region)
);
