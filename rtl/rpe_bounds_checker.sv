module rpe_bounds_checker
  import rpe_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int PASS = 0,
    parameter int FLAG_SUM_W = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        advance,
    input logic                        pass_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    // slots are read in part
    input slot_t                       slot_in,
    input slot_t                       slot_out,
    // the node's window, cursor and descriptor are read in part
    input slot_t                       node,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        node_process,
    input flag_prof_t                  flag_profile,
    input logic                        profile_error,
    input logic  [1:0][FLAG_SUM_W-1:0] flag_total,
    input logic                        passed,
    input logic                        proceed,
    input logic                        handover,
    input exc_e                        exc
);

  localparam int WIDE_W = 48;

  function automatic int unsigned length_bytes(logic [2:0] field_bytes);
    if (field_bytes == 3'd0) return 1;
    if (field_bytes > 3'd4) return 4;
    return int'(field_bytes);
  endfunction

  // base length by the specification's length function, at full width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDE_W-1:0] base_length(slot_t slot);
    logic        [31:0] field;
    logic        [31:0] masked;
    logic        [31:0] swapped;
    int unsigned        bytes;
    int unsigned        shift;
    int unsigned        position;

    if (!slot.desc.len_enable) return WIDE_W'(slot.desc.min_len);

    bytes = length_bytes(slot.desc.len_bytes);
    field = '0;
    for (int field_byte = 0; field_byte < 4; field_byte++) begin
      position = int'(slot.cursor) + int'(slot.desc.len_off) + field_byte;
      if (field_byte < bytes && position < WINDOW_BYTES) begin
        field[field_byte*8+:8] = slot.window[position*8+:8];
      end
    end

    shift = 0;
    for (int mask_bit = 31; mask_bit >= 0; mask_bit--) begin
      if (slot.desc.len_mask[mask_bit]) shift = mask_bit;
    end
    masked  = (field & slot.desc.len_mask) >> shift;

    swapped = masked;
    if (slot.desc.len_swap) begin
      swapped = '0;
      for (int swap_byte = 0; swap_byte < 4; swap_byte++) begin
        if (swap_byte < bytes) swapped[swap_byte*8+:8] = masked[(bytes-1-swap_byte)*8+:8];
      end
    end

    return WIDE_W'(swapped) * WIDE_W'(slot.desc.len_mult) + WIDE_W'(slot.desc.len_add);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // sizes of the present flags, from the big-endian flags word at word_off
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDE_W-1:0] flag_length(slot_t slot, flag_prof_t profile);
    logic [15:0] word;
    int unsigned position;
    flag_length = '0;
    if (!slot.desc.flag_enable) return flag_length;
    word = '0;
    for (int word_byte = 0; word_byte < 2; word_byte++) begin
      position = int'(slot.cursor) + int'(profile.word_off) + word_byte;
      if (position < WINDOW_BYTES) word[(1-word_byte)*8+:8] = slot.window[position*8+:8];
    end
    for (int i = 0; i < FLAGS; i++) begin
      if (profile.flag[i].enable && (word & profile.flag[i].mask) == profile.flag[i].value) begin
        flag_length = flag_length + WIDE_W'(profile.flag[i].size);
      end
    end
  endfunction

  // window length, running cursor and every TLV region inside the window. a second-pass slot
  // keeps the regions of the head window below its resume stage, which are not checked here
  function automatic logic slot_held(slot_t slot);
    slot_held = (slot.win_len <= WIN_LEN_W'(WINDOW_BYTES)) &&
        (!slot.running || (slot.cursor <= slot.win_len));
    for (int k = 0; k < STAGES; k++) begin
      if (slot.regions[k].valid && ((PASS == 0) || (k >= int'(slot.resume_stage))) &&
          ((slot.regions[k].length == '0) ||
          (WIDE_W'(slot.regions[k].offset) + WIDE_W'(slot.regions[k].length) >
          WIDE_W'(slot.win_len)))) begin
        slot_held = 1'b0;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // flag profile of the node, taken with it from stage cycle 1, and the mode it entered with
  flag_prof_t       node_profile;
  logic       [1:0] mode;

  always_ff @(posedge clk) begin
    if (advance) begin
      node_profile <= flag_profile;
      mode         <= {mode[0], pass_enable};
    end
  end

  logic [WIDE_W-1:0] base_len;
  logic [WIDE_W-1:0] flag_len;
  logic [WIDE_W-1:0] min_end;
  logic [WIDE_W-1:0] header_end;
  logic [WIDE_W-1:0] window_end;
  logic              short_length;
  logic              checked;

  assign base_len = base_length(node);
  assign flag_len = flag_length(node, node_profile);
  assign min_end = WIDE_W'(node.cursor) + WIDE_W'(node.desc.min_len);
  assign header_end = WIDE_W'(node.cursor) + base_len + flag_len;
  assign window_end = WIDE_W'(node.win_len);
  assign short_length = node.desc.len_enable && (base_len < WIDE_W'(node.desc.min_len));
  assign checked = node_process && !profile_error;

  // a head lane walk in mode on is handed over at its first read past a full window
  logic past_window;
  logic handover_allowed;

  assign past_window = !node.whole && ((min_end > window_end) ||
      (!short_length && (header_end > window_end)));
  assign handover_allowed = (PASS == 0) && mode[1] && node.full && !node.gap && !node.resumed;

  // a read past the window of a packet not held whole ends the walk with truncation
  a_minimum_past_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && !node.whole && (min_end > window_end) |->
      (exc == EXC_TRUNCATED) && !passed && !proceed);

  a_header_past_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && !node.whole && (min_end <= window_end) && !short_length &&
      (header_end > window_end) |->
      (exc == EXC_TRUNCATED) && !passed && !proceed);

  a_past_window_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && past_window |-> handover == handover_allowed);

  a_handover_only_past_window :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> node_process && past_window);

  // the slot leaves stopped, with the truncation code or handed over at this stage
  logic out_past_window;
  logic out_handover_allowed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_past_window <= 1'b0;
    end else if (advance) begin
      out_past_window      <= checked && past_window;
      out_handover_allowed <= handover_allowed;
    end
  end

  a_past_window_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_past_window |->
      !slot_out.running && (out_handover_allowed ?
      (slot_out.resumed && (slot_out.resume_stage == STAGE_W'(STAGE)) &&
       (slot_out.exc == EXC_NONE)) : (slot_out.exc == EXC_TRUNCATED)));

  a_passed_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_process && passed |-> (min_end <= window_end) && (header_end <= window_end));

  // the flag sizes reach the header bound exactly, with no carry dropped
  a_flag_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_process |-> (WIDE_W'(flag_total[0]) + WIDE_W'(flag_total[1])) == flag_len);

  // every slot between stages keeps to what the header bound of the next stage relies on
  a_slot_in_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_in.valid |-> slot_held(slot_in));

  a_slot_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_out.valid |-> slot_held(slot_out));

  a_whole_minimum_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && node.whole && (min_end > window_end) |->
      (exc == EXC_LENGTH) && !passed && !proceed);

  a_whole_header_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && node.whole && (min_end <= window_end) && !short_length &&
      (header_end > window_end) |->
      (exc == EXC_LENGTH) && !passed && !proceed);

  // head lanes: no region of this stage or later on entry, and a handed-over slot stays stopped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic regions_from(slot_t slot, int first);
    regions_from = 1'b0;
    for (int k = 0; k < STAGES; k++) begin
      if (slot.regions[k].valid && (k >= first)) begin
        regions_from = 1'b1;
      end
    end
  endfunction

  function automatic logic handed_over_held(slot_t slot, int last_stage);
    return !slot.running && (slot.cursor <= slot.win_len) &&
        (int'(slot.resume_stage) <= last_stage) && !regions_from(slot, int'(slot.resume_stage));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  if (PASS == 0) begin : g_head_lane
    a_slot_in_no_later_region :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_in.valid |-> !regions_from(slot_in, STAGE));

    a_slot_in_handed_over :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_in.valid && slot_in.resumed |-> handed_over_held(slot_in, STAGE - 1));

    a_slot_out_handed_over :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_out.valid && slot_out.resumed |-> handed_over_held(slot_out, STAGE));
  end

endmodule

bind rpe_parse_stage rpe_bounds_checker #(
    .STAGE     (STAGE),
    .PASS      (PASS),
    .FLAG_SUM_W(FLAG_SUM_W)
) u_bounds_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .pass_enable  (pass_enable),
    .slot_in      (slot_in),
    .slot_out     (slot_out),
    .node         (slot_2),
    .node_process (process_2),
    .flag_profile (flag_profile_1),
    .profile_error(prof_parity_2 || prof_config_2),
    .flag_total   (flag_total_2),
    .passed       (passed_c3),
    .proceed      (proceed_c3),
    .handover     (handover_c3),
    .exc          (exc_c3)
);
