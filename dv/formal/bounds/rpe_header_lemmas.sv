module rpe_header_lemmas
  import rpe_pkg::*;
#(
    parameter int STAGE     = 0,
    parameter int SPAN      = VIEW_BYTES + 3,
    parameter int PRODUCT_W = 13,
    parameter int SUM_W     = 15
) (
    input logic                                  clk,
    input slot_t                                 slot_in,
    input logic        [SPAN-1:0][          7:0] view_c1,
    input logic        [     4:0]                mask_shift_c1,
    input slot_t                                 slot_1,
    input logic        [SPAN-1:0][          7:0] view_1,
    input logic        [     4:0]                mask_shift_1,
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
    input slot_t                                 slot_c3
);

  localparam int WIDE_W = 48;

  // the lemmas hold for every value of the registers, so they are checked in
  // the first cycle only, where the registers without reset are free
  logic lemma_step = 1'b1;

  always_ff @(posedge clk) lemma_step <= 1'b0;

  // values the solver picks freely, held from cycle to cycle
  logic [       7:0] probe;
  logic [WIDE_W-1:0] ghost_length;

  always_ff @(posedge clk) begin
    probe        <= probe;
    ghost_length <= ghost_length;
  end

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

  // stage cycle 2 registers against the node they hold and its header length.
  // a saturated product stands for any length past the window, and an exact
  // one is below 15 x 511, so the 15-bit sums of the checks never wrap
  function automatic logic length_held(desc_t desc, logic [3:0][PRODUCT_W-1:0] partial,
                                       logic saturate, logic [WIDE_W-1:0] length);
    logic [WIDE_W-1:0] product;
    product = '0;
    for (int k = 0; k < 4; k++) product = product + WIDE_W'(partial[k]);
    if (!desc.len_enable) return product == '0 && !saturate && length == WIDE_W'(desc.min_len);
    if (saturate) return length >= WIDE_W'(2 * WINDOW_BYTES);
    return product <= WIDE_W'(15 * 511) && product + WIDE_W'(desc.len_add) == length;
  endfunction

  function automatic logic terms_held(slot_t slot, logic [1:0][7:0] flag_total,
                                      logic [SUM_W-1:0] base_add, logic [SUM_W-1:0] start,
                                      logic [SUM_W-1:0] end_bias, logic [SUM_W-1:0] short_bias,
                                      logic [SUM_W-1:0] region_bias,
                                      logic [SUM_W-1:0] open_bias, logic min_fail);
    logic [SUM_W-1:0] base;
    base = SUM_W'(slot.desc.len_enable ? slot.desc.len_add : slot.desc.min_len);
    return (slot.desc.flag_enable || flag_total == '0) && base_add == base &&
        start == SUM_W'(slot.cursor) + base &&
        end_bias == SUM_W'(slot.cursor) + base - SUM_W'(slot.win_len) - SUM_W'(1) &&
        short_bias == SUM_W'(slot.desc.len_add) - SUM_W'(slot.desc.min_len) &&
        region_bias == base - SUM_W'(slot.desc.tlv_off) &&
        open_bias == base - SUM_W'(slot.desc.tlv_off) - SUM_W'(1) &&
        min_fail == (WIDE_W'(slot.cursor) + WIDE_W'(slot.desc.min_len) > WIDE_W'(slot.win_len));
  endfunction

`ifdef RPE_PROVE_VIEW
  // stage cycle 1, the view holds the window bytes at the cursor, zero at or past the end
  always_comb begin
    if (lemma_step) begin
      assert (mask_shift_c1 == lowest_set(slot_in.desc.len_mask));
      if (int'(probe) < SPAN) begin
        if (int'(slot_in.cursor) + int'(probe) < WINDOW_BYTES) begin
          assert (view_c1[probe] == slot_in.window[8*(int'(slot_in.cursor)+int'(probe))+:8]);
        end else begin
          assert (view_c1[probe] == 8'h00);
        end
      end
    end
  end
`endif

`ifdef RPE_PROVE_LENGTH
  // stage cycle 2, the length function and the terms of the checks
  always_comb begin
    if (lemma_step) begin
      assume (mask_shift_1 == lowest_set(slot_1.desc.len_mask));
      assert (length_held(slot_1.desc, partial_c2, saturate_c2,
                          header_length(slot_1.desc, view_1)));
      assert (terms_held(slot_1, flag_total_c2, base_add_c2, start_c2, end_bias_c2, short_bias_c2,
                         region_bias_c2, open_bias_c2, min_fail_c2));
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
  assign header_end   = WIDE_W'(slot_2.cursor) + ghost_length;
  assign window_end   = WIDE_W'(slot_2.win_len);
  assign short_length = slot_2.desc.len_enable && ghost_length < WIDE_W'(slot_2.desc.min_len);
  assign passed       = slot_c3.hdr_count != slot_2.hdr_count;
  assign region       = slot_c3.regions[STAGE];

  // nodes arrive as the stage before leaves them, flag fields are left out
  always_comb begin
    if (lemma_step) begin
      assume (length_held(slot_2.desc, partial_2, saturate_2, ghost_length));
      assume (terms_held(slot_2, flag_total_2, base_add_2, start_2, end_bias_2, short_bias_2,
                         region_bias_2, open_bias_2, min_fail_2));
      assume (region_offset_2 == 8'(slot_2.cursor + CURSOR_W'(slot_2.desc.tlv_off)));
      assume (process_2 == (slot_2.valid && slot_2.running));
      if (slot_2.valid) begin
        assume (slot_2.win_len <= WIN_LEN_W'(WINDOW_BYTES));
        if (slot_2.running) assume (slot_2.cursor <= slot_2.win_len);
        assume (!slot_2.desc.flag_enable);
      end
    end
  end

  // a header past the window ends the walk with truncation once the minimum and the length
  // function have passed, unless a profile check failed first
  always_comb begin
    if (lemma_step) begin
      if (process_2 && !slot_2.whole && min_end <= window_end && !short_length &&
          header_end > window_end) begin
        assert (!slot_c3.running && !passed);
        assert ((slot_c3.exc == EXC_TRUNCATED) || (prof_parity_2 && slot_c3.exc == EXC_PARITY) ||
                (prof_config_2 && slot_c3.exc == EXC_CONFIG));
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

  // the slot leaves as the next stage assumes it arrives
  always_comb begin
    if (lemma_step) begin
      if (slot_c3.valid) begin
        assert (slot_c3.win_len == slot_2.win_len);
        assert (!slot_c3.running || slot_c3.cursor <= slot_c3.win_len);
      end
    end
  end
`endif

endmodule

bind rpe_parse_stage rpe_header_lemmas #(
    .STAGE    (STAGE),
    .SPAN     (SPAN),
    .PRODUCT_W(PRODUCT_W),
    .SUM_W    (SUM_W)
) u_lemmas (
    .*
);
