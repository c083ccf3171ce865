module rpe_resume_lemmas
  import rpe_pkg::*;
  import rpe_formal_pkg::*;
(
    input logic                 clk,
    input slot_t                held,
    input slot_t                slot_1,
    input logic [WIN_LEN_W-1:0] head_left_1,
    input slot_t                resume
);

  logic lemma_step = 1'b1;

  always_ff @(posedge clk) lemma_step <= 1'b0;

  // a handed-over slot as the last stage of a head lane leaves it
  function automatic logic handed_held(slot_t slot);
    return slot.resumed && slot_held_at(slot, 0, STAGES);
  endfunction

  logic shift_held;
  logic resume_held;

  assign shift_held = !slot_1.valid || (handed_held(slot_1) && head_left_1 ==
      ((slot_1.win_len > slot_1.cursor) ? slot_1.win_len - slot_1.cursor : '0));

  // the entry slot of the second-pass lane, as its first stage assumes it
  assign resume_held = !resume.valid || (slot_held_at(resume, 1, 0) && resume.resumed &&
      resume.running && resume.cursor == '0);

  // the wait output is cut free and taken as the lanes leave it. the run checks that the shift
  // registers and the entry slot hold their invariants after one clock edge
  always_comb begin
    if (held.valid) assume (handed_held(held));
    if (lemma_step) begin
      assume (shift_held);
      assume (resume_held);
    end else begin
      assert (shift_held);
      assert (resume_held);
    end
  end

endmodule

bind rpe_pass_handover rpe_resume_lemmas u_resume_lemmas (
    .clk        (clk),
    .held       (held),
    .slot_1     (slot_1),
    .head_left_1(head_left_1),
    .resume     (resume)
);
