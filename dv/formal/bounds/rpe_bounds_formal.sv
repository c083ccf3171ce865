module rpe_bounds_formal
  import rpe_pkg::*;
(
    input logic                            clk,
    input logic                            advance,
    input slot_t                           slot_in,
    input match_rsp_t                      match_rsp,
    input flag_store_t [FLAG_PROFILES-1:0] flag_prof,
    input tlv_store_t  [ TLV_PROFILES-1:0] tlv_prof
);

  localparam int WIDE_W = 48;

  // reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // stage under proof
  slot_t      slot_out;
  match_req_t match_req;

  rpe_parse_stage #(
      .STAGE(0)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .slot_in  (slot_in),
      .slot_out (slot_out),
      .match_req(match_req),
      .match_rsp(match_rsp),
      .flag_prof(flag_prof),
      .tlv_prof (tlv_prof)
  );

  // walks reach a stage with the cursor inside the window, which the header bound of the stage
  // before guarantees
  assume property (@(posedge clk) slot_in.win_len <= WIN_LEN_W'(WINDOW_BYTES));
  assume property (@(posedge clk) !slot_in.running || (slot_in.cursor <= slot_in.win_len));

  // flag fields and TLV regions are left out, and the length field lies inside the minimum
  // length as the driver must keep it
  assume property (@(posedge clk) !slot_in.desc.flag_enable && !slot_in.desc.tlv_enable);
  assume property (@(posedge clk) !slot_in.desc.len_enable ||
                   (9'(slot_in.desc.len_off) + 9'(length_bytes(
      slot_in.desc.len_bytes
  )) <= 9'(slot_in.desc.min_len)));

  function automatic int unsigned length_bytes(logic [2:0] field_bytes);
    if (field_bytes == 3'd0) return 1;
    if (field_bytes > 3'd4) return 4;
    return int'(field_bytes);
  endfunction

  // header length by the specification's length function, computed at full width
  function automatic logic [WIDE_W-1:0] header_length(slot_t slot);
    logic [31:0] field;
    logic [31:0] masked;
    logic [31:0] swapped;
    int unsigned bytes;
    int unsigned shift;
    int unsigned position;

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

  // the slot that entered three unstalled cycles ago
  slot_t [2:0] shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) begin
        shadow[i].valid   <= 1'b0;
        shadow[i].running <= 1'b0;
      end
    end else if (advance) begin
      shadow <= {shadow[1:0], slot_in};
    end
  end

  slot_t              node;
  logic               processed;
  logic  [WIDE_W-1:0] node_length;
  logic  [WIDE_W-1:0] min_end;
  logic  [WIDE_W-1:0] header_end;
  logic  [WIDE_W-1:0] window_end;
  logic               short_length;
  logic               passed;

  assign node         = shadow[2];
  assign processed    = started && node.valid && node.running;
  assign node_length  = header_length(node);
  assign min_end      = WIDE_W'(node.cursor) + WIDE_W'(node.desc.min_len);
  assign header_end   = WIDE_W'(node.cursor) + node_length;
  assign window_end   = WIDE_W'(node.win_len);
  assign short_length = node.desc.len_enable && (node_length < WIDE_W'(node.desc.min_len));
  assign passed       = slot_out.hdr_count != node.hdr_count;

`ifdef RPE_PROVE_MINIMUM
  // a minimum that passes the window of a packet not held whole ends the walk with truncation
  assert property (@(posedge clk) !processed || node.whole || (min_end <= window_end) ||
                   ((slot_out.exc == EXC_TRUNCATED) && !slot_out.running && !passed));

  // a packet held whole gets the length code instead
  assert property (@(posedge clk) !processed || !node.whole || (min_end <= window_end) ||
                   ((slot_out.exc == EXC_LENGTH) && !slot_out.running && !passed));
`endif

`ifdef RPE_PROVE_HEADER
  // one-byte length fields, as in IPv4, TCP, IPv6 extension headers and Geneve
  assume property (@(posedge clk) slot_in.desc.len_bytes <= 3'd1);

  // a header past the window ends the walk with truncation once the minimum and the length
  // function have passed
  assert property (@(posedge clk) !processed || node.whole || (min_end > window_end) ||
                   short_length || (header_end <= window_end) ||
                   ((slot_out.exc == EXC_TRUNCATED) && !slot_out.running && !passed));

  // a node that passes never read past the window
  assert property (@(posedge clk) !processed || !passed ||
                   ((min_end <= window_end) && (header_end <= window_end)));
`endif

endmodule
