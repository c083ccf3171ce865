module rpe_header_lemmas
  import rpe_pkg::*;
  import rpe_formal_pkg::*;
#(
    parameter int STAGE     = 0,
    parameter int PASS      = 0,
    parameter int SPAN      = VIEW_BYTES + 3,
    parameter int PRODUCT_W = 13,
    parameter int SUM_W     = 15
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  advance,
    input logic                                  pass_enable,
    input slot_t                                 slot_in,
    input logic        [SPAN-1:0][          7:0] view_c1,
    input logic        [     4:0]                mask_shift_c1,
    input logic                                  process_1,
    input slot_t                                 slot_1,
    input logic        [SPAN-1:0][          7:0] view_1,
    input logic        [     4:0]                mask_shift_1,
    input flag_prof_t                            flag_profile_1,
    input logic        [     3:0][PRODUCT_W-1:0] partial_c2,
    input logic                                  saturate_c2,
    input logic        [     1:0][          7:0] flag_total_c2,
    input logic        [SUM_W-1:0]               base_add_c2,
    input logic        [SUM_W-1:0]               start_c2,
    input logic        [SUM_W-1:0]               end_bias_c2,
    input logic        [SUM_W-1:0]               short_bias_c2,
    input logic        [SUM_W-1:0]               region_bias_c2,
    input logic        [SUM_W-1:0]               open_bias_c2,
    input logic                                  min_fail_c2,
    input logic                                  process_2,
    input slot_t                                 slot_2,
    input logic        [     3:0][PRODUCT_W-1:0] partial_2,
    input logic                                  saturate_2,
    input logic        [     1:0][          7:0] flag_total_2,
    input logic        [SUM_W-1:0]               base_add_2,
    input logic        [SUM_W-1:0]               start_2,
    input logic        [SUM_W-1:0]               end_bias_2,
    input logic        [SUM_W-1:0]               short_bias_2,
    input logic        [SUM_W-1:0]               region_bias_2,
    input logic        [SUM_W-1:0]               open_bias_2,
    input logic        [     7:0]                region_offset_2,
    input logic                                  min_fail_2,
    input logic                                  prof_parity_2,
    input logic                                  prof_config_2,
    input slot_t                                 slot_c3,
    input slot_t                                 slot_out
);

  localparam int WIDE_W = 48;

  // the cycle lemmas hold for every value of the registers, so they are checked in the first
  // cycle only, where the registers without reset are free. the carry lemma assumes its
  // invariants there and checks them one clock edge later
  logic lemma_step = 1'b1;

  always_ff @(posedge clk) lemma_step <= 1'b0;

  // values the solver picks freely, held from cycle to cycle
  logic [7:0] probe;

  always_ff @(posedge clk) probe <= probe;

  function automatic int unsigned length_bytes(logic [2:0] field_bytes);
    if (field_bytes == 3'd0) return 1;
    if (field_bytes > 3'd4) return 4;
    return int'(field_bytes);
  endfunction

  function automatic logic [4:0] lowest_set(logic [31:0] mask);
    lowest_set = '0;
    for (int mask_bit = 31; mask_bit >= 0; mask_bit--) begin
      if (mask[mask_bit]) lowest_set = 5'(mask_bit);
    end
  endfunction

  // header bytes at or past the window end read as zero
  function automatic logic [7:0] window_byte(logic [WINDOW_W-1:0] window, int index);
    if (index >= WINDOW_BYTES) return 8'h00;
    return window[8*index+:8];
  endfunction

  // header length by the length function of the interface specification, at full width
  function automatic logic [WIDE_W-1:0] header_length(desc_t desc, logic [SPAN-1:0][7:0] view);
    logic [31:0] field;
    logic [31:0] masked;
    logic [31:0] swapped;
    int unsigned bytes;

    if (!desc.len_enable) return WIDE_W'(desc.min_len);

    bytes = length_bytes(desc.len_bytes);
    field = '0;
    for (int field_byte = 0; field_byte < 4; field_byte++) begin
      if (field_byte < bytes) field[field_byte*8+:8] = view[int'(desc.len_off)+field_byte];
    end
    masked  = (field & desc.len_mask) >> lowest_set(desc.len_mask);

    swapped = masked;
    if (desc.len_swap) begin
      swapped = '0;
      for (int swap_byte = 0; swap_byte < 4; swap_byte++) begin
        if (swap_byte < bytes) swapped[swap_byte*8+:8] = masked[(bytes-1-swap_byte)*8+:8];
      end
    end

    return WIDE_W'(swapped) * WIDE_W'(desc.len_mult) + WIDE_W'(desc.len_add);
  endfunction

  // sizes of the present flags, from the big-endian flags word at word_off
  function automatic logic [WIDE_W-1:0] flag_length(desc_t desc, logic [SPAN-1:0][7:0] view,
                                                    flag_prof_t profile);
    logic [15:0] word;
    flag_length = '0;
    if (!desc.flag_enable) return flag_length;
    word = {view[int'(profile.word_off)], view[int'(profile.word_off)+1]};
    for (int i = 0; i < FLAGS; i++) begin
      if (profile.flag[i].enable && (word & profile.flag[i].mask) == profile.flag[i].value) begin
        flag_length = flag_length + WIDE_W'(profile.flag[i].size);
      end
    end
  endfunction

  // stage cycle 2 registers against the node they hold and its header length.
  // a saturated product stands for any length past the window, and an exact
  // one is below 15 x 511, so the 15-bit sums of the checks never wrap. every
  // length of the function is below 2^40, which keeps the 48-bit ends from wrapping
  function automatic logic length_held(desc_t desc, logic [3:0][PRODUCT_W-1:0] partial,
                                       logic saturate, logic [WIDE_W-1:0] length);
    logic [WIDE_W-1:0] product;
    product = '0;
    for (int k = 0; k < 4; k++) product = product + WIDE_W'(partial[k]);
    if (!desc.len_enable) return product == '0 && !saturate && length == WIDE_W'(desc.min_len);
    if (saturate) return length >= WIDE_W'(2 * WINDOW_BYTES) && length < (WIDE_W'(1) << 40);
    return product <= WIDE_W'(15 * 511) && product + WIDE_W'(desc.len_add) == length;
  endfunction

  // the carry-save pair of the flag sizes adds up exactly, without a dropped carry
  function automatic logic flag_held(desc_t desc, logic [1:0][7:0] flag_total,
                                     logic [WIDE_W-1:0] length);
    if (!desc.flag_enable) return flag_total == '0 && length == '0;
    return WIDE_W'(flag_total[0]) + WIDE_W'(flag_total[1]) == length;
  endfunction

  function automatic logic terms_held(slot_t slot, logic [SUM_W-1:0] base_add,
                                      logic [SUM_W-1:0] start, logic [SUM_W-1:0] end_bias,
                                      logic [SUM_W-1:0] short_bias,
                                      logic [SUM_W-1:0] region_bias,
                                      logic [SUM_W-1:0] open_bias, logic min_fail);
    logic [SUM_W-1:0] base;
    base = SUM_W'(slot.desc.len_enable ? slot.desc.len_add : slot.desc.min_len);
    return base_add == base && start == SUM_W'(slot.cursor) + base &&
        end_bias == SUM_W'(slot.cursor) + base - SUM_W'(slot.win_len) - SUM_W'(1) &&
        short_bias == SUM_W'(slot.desc.len_add) - SUM_W'(slot.desc.min_len) &&
        region_bias == base - SUM_W'(slot.desc.tlv_off) &&
        open_bias == base - SUM_W'(slot.desc.tlv_off) - SUM_W'(1) &&
        min_fail == (WIDE_W'(slot.cursor) + WIDE_W'(slot.desc.min_len) > WIDE_W'(slot.win_len));
  endfunction

  // the window byte at the probe, taken with the node into cycle 1, and the node of stage cycle 2
  // with its header and flag lengths by the specification, taken with it from cycle 1. a value
  // taken with a node is compared with the node's own register instead of recomputed from it
  slot_t             node_1;
  logic [       7:0] window_byte_1;
  logic [WIDE_W-1:0] base_length_c2;
  logic [WIDE_W-1:0] flag_length_c2;
  slot_t             node_2;
  logic [WIDE_W-1:0] base_length_2;
  logic [WIDE_W-1:0] flag_length_2;

  assign base_length_c2 = header_length(slot_1.desc, view_1);
  assign flag_length_c2 = flag_length(slot_1.desc, view_1, flag_profile_1);

  always_ff @(posedge clk) begin
    if (advance) begin
      node_1        <= slot_in;
      window_byte_1 <= window_byte(slot_in.window, int'(slot_in.cursor) + int'(probe));
      node_2        <= slot_1;
      base_length_2 <= base_length_c2;
      flag_length_2 <= flag_length_c2;
    end
  end

  // what each cycle's lemma assumes of the registers in front of it. a second-pass stage walks
  // a slot only from its resume stage on
  function automatic logic walked(slot_t slot);
    return slot.valid && slot.running && (PASS == 0 || STAGE >= int'(slot.resume_stage));
  endfunction

  logic input_held;
  logic cycle_1_slot_held;
  logic cycle_1_held;
  logic cycle_2_held;
  logic output_held;

  assign input_held = !slot_in.valid || slot_held_at(slot_in, PASS, STAGE);

  assign cycle_1_slot_held = process_1 == walked(slot_1) &&
      (!slot_1.valid || slot_held_at(slot_1, PASS, STAGE));

  always_comb begin
    cycle_1_held = cycle_1_slot_held;
    if (slot_1.valid) cycle_1_held &= slot_1 == node_1;
    if (process_1) begin
      cycle_1_held &= mask_shift_1 == lowest_set(slot_1.desc.len_mask);
      if (int'(probe) < SPAN) cycle_1_held &= view_1[probe] == window_byte_1;
    end
  end

  always_comb begin
    cycle_2_held = process_2 == walked(slot_2) &&
        (!slot_2.valid || slot_held_at(slot_2, PASS, STAGE));
    if (slot_2.valid) cycle_2_held &= slot_2 == node_2;
    if (process_2) begin
      cycle_2_held &= length_held(slot_2.desc, partial_2, saturate_2, base_length_2) &&
          flag_held(slot_2.desc, flag_total_2, flag_length_2) &&
          terms_held(slot_2, base_add_2, start_2, end_bias_2, short_bias_2, region_bias_2,
                     open_bias_2, min_fail_2) &&
          region_offset_2 == 8'(slot_2.cursor + CURSOR_W'(slot_2.desc.tlv_off));
    end
  end

  assign output_held = !slot_out.valid || slot_held_at(slot_out, PASS, STAGE + 1);

  // what each cycle's lemma asserts of the values its registers take next
  logic view_taken;
  logic length_taken;
  logic checks_taken;

  always_comb begin
    view_taken = mask_shift_c1 == lowest_set(slot_in.desc.len_mask);
    if (int'(probe) < SPAN) begin
      view_taken &= view_c1[probe] ==
          window_byte(slot_in.window, int'(slot_in.cursor) + int'(probe));
    end
  end

  assign length_taken = length_held(slot_1.desc, partial_c2, saturate_c2, base_length_c2) &&
      flag_held(slot_1.desc, flag_total_c2, flag_length_c2) &&
      terms_held(slot_1, base_add_c2, start_c2, end_bias_c2, short_bias_c2, region_bias_c2,
                 open_bias_c2, min_fail_c2);

  assign checks_taken = !slot_c3.valid || slot_held_at(slot_c3, PASS, STAGE + 1);

`ifdef RPE_PROVE_VIEW
  // stage cycle 1, the view holds the window bytes at the cursor, zero at or past the end
  always_comb begin
    if (lemma_step) begin
      assert (view_taken);
    end
  end
`endif

`ifdef RPE_PROVE_LENGTH
  // stage cycle 2, the length function and the terms of the checks
  always_comb begin
    if (lemma_step) begin
      assume (mask_shift_1 == lowest_set(slot_1.desc.len_mask));
      assert (length_held(slot_1.desc, partial_c2, saturate_c2, base_length_c2));
      assert (terms_held(slot_1, base_add_c2, start_c2, end_bias_c2, short_bias_c2,
                         region_bias_c2, open_bias_c2, min_fail_c2));
    end
  end
`endif

`ifdef RPE_PROVE_FLAGS
  // stage cycle 2, the flag sizes
  always_comb begin
    if (lemma_step) begin
      assert (flag_held(slot_1.desc, flag_total_c2, flag_length_c2));
    end
  end
`endif

`ifdef RPE_PROVE_CHECKS
  // stage cycle 3, the outcome of a node against its header and the window
  logic [WIDE_W-1:0] min_end;
  logic [WIDE_W-1:0] header_end;
  logic [WIDE_W-1:0] window_end;
  logic              short_length;
  logic              passed;
  region_t           region;

  assign min_end      = WIDE_W'(slot_2.cursor) + WIDE_W'(slot_2.desc.min_len);
  assign header_end   = WIDE_W'(slot_2.cursor) + base_length_2 + flag_length_2;
  assign window_end   = WIDE_W'(slot_2.win_len);
  assign short_length = slot_2.desc.len_enable && base_length_2 < WIDE_W'(slot_2.desc.min_len);
  assign passed       = slot_c3.hdr_count != slot_2.hdr_count;
  assign region       = slot_c3.regions[STAGE];

  // the node and its lengths arrive as cycle 2 leaves them
  always_comb begin
    if (lemma_step) begin
      assume (cycle_2_held);
    end
  end

`ifdef RPE_PROVE_CHECKS
  // a node whose minimum, or whose header once the length function has passed, ends past the
  // window. with the mode on a head lane node of a full window packet is handed over unless a
  // profile check failed first
  logic bound_fail;
  logic handover_due;

  assign bound_fail = min_end > window_end || (!short_length && header_end > window_end);
  assign handover_due = PASS == 0 && pass_enable && slot_2.full && !slot_2.gap &&
      !slot_2.whole && !prof_parity_2 && !prof_config_2;
`endif

`ifdef RPE_CHECKS_BOUND
  // every other such node ends the walk with the first failing check's code, as with the mode off
  exc_e  bound_exc;
  slot_t handed;

  always_comb begin
    if (prof_parity_2) bound_exc = EXC_PARITY;
    else if (prof_config_2) bound_exc = EXC_CONFIG;
    else if (slot_2.whole) bound_exc = EXC_LENGTH;
    else bound_exc = EXC_TRUNCATED;
  end

  // a handed-over node writes nothing and keeps the slot as it entered
  always_comb begin
    handed              = slot_2;
    handed.running      = 1'b0;
    handed.resumed      = 1'b1;
    handed.resume_stage = STAGE_W'(STAGE);
  end

  always_comb begin
    if (lemma_step) begin
      if (process_2 && bound_fail) begin
        if (handover_due) begin
          assert (slot_c3 == handed);
        end else begin
          assert (!slot_c3.running && !passed && slot_c3.exc == bound_exc);
          assert (slot_c3.resumed == slot_2.resumed);
          assert (slot_c3.resume_stage == slot_2.resume_stage);
        end
      end
    end
  end
`endif

`ifdef RPE_CHECKS_HANDOVER
  // no other node hands over, so a walk hands over at most once and never in the second pass
  always_comb begin
    if (lemma_step) begin
      if (slot_c3.resumed != slot_2.resumed || slot_c3.resume_stage != slot_2.resume_stage) begin
        assert (process_2 && bound_fail && handover_due);
      end
    end
  end

  // a node that passes never read past the window
  always_comb begin
    if (lemma_step) begin
      if (process_2 && passed) begin
        assert (min_end <= window_end && header_end <= window_end);
      end
    end
  end

  // a slot not walked here, below its resume stage among them, leaves as it came
  always_comb begin
    if (lemma_step) begin
      if (!process_2) assert (slot_c3 == slot_2);
    end
  end
`endif

`ifdef RPE_CHECKS_REGION
  // a TLV region starts at or after the cursor and ends with the header
  always_comb begin
    if (lemma_step) begin
      if (process_2 && region.valid) begin
        assert (passed);
        assert (WIDE_W'(region.offset) >= WIDE_W'(slot_2.cursor));
        assert (WIDE_W'(region.offset) + WIDE_W'(region.length) == header_end);
      end
    end
  end

`endif

`ifdef RPE_CHECKS_SLOT
  // the slot leaves as the next stage assumes it arrives
  always_comb begin
    if (lemma_step) begin
      assert (checks_taken);
      if (slot_c3.valid) assert (slot_c3.win_len == slot_2.win_len);
    end
  end
`endif
`endif

`ifdef RPE_PROVE_CARRY
  // the registers of one cycle, after one clock edge with any advance and reset, hold what the
  // next cycle's lemma assumes, given that they did before and that the combinational outputs
  // in front of them hold what the lemma of that cycle asserts. the run cuts those outputs
  // free, so that only the registers are checked
  always_comb begin
    if (lemma_step) begin
`ifdef RPE_CARRY_1
      assume (input_held);
      assume (cycle_1_held);
      assume (view_taken);
`endif
`ifdef RPE_CARRY_2
      assume (cycle_1_slot_held);
      assume (cycle_2_held);
      if (process_1) assume (length_taken);
`endif
`ifdef RPE_CARRY_OUT
      assume (output_held);
      assume (checks_taken);
`endif
    end else begin
`ifdef RPE_CARRY_1
      assert (cycle_1_held);
`endif
`ifdef RPE_CARRY_2
      assert (cycle_2_held);
`endif
`ifdef RPE_CARRY_OUT
      assert (output_held);
`endif
    end
  end
`endif

endmodule

bind rpe_parse_stage rpe_header_lemmas #(
    .STAGE    (STAGE),
    .PASS     (PASS),
    .SPAN     (SPAN),
    .PRODUCT_W(PRODUCT_W),
    .SUM_W    (SUM_W)
) u_lemmas (
    .*
);
