module rpe_entry_lemmas
  import rpe_pkg::*;
  import rpe_formal_pkg::*;
(
    input head_t head,
    input slot_t slot
);

  // the head's window length is at most the window, and the lane starts the walk from it
  always_comb begin
    if (head.valid) assume (head.win_len <= WIN_LEN_W'(WINDOW_BYTES));
    if (slot.valid) assert (slot_held_at(slot, 0, 0));
  end

endmodule

bind rpe_lane rpe_entry_lemmas u_entry_lemmas (
    .head(head.head),
    .slot(stage_slot[0])
);
