module rpe_bounds_formal
  import rpe_pkg::*;
(
    input logic                            clk,
    input logic                            advance,
    input slot_t                           slot_in,
    input match_rsp_t                      match_rsp,
    input flag_store_t [FLAG_PROFILES-1:0] flag_prof,
    input tlv_store_t  [ TLV_PROFILES-1:0] tlv_prof,
    input logic [HASH_PROFILES-1:0][EPOCHS-1:0] hash_member,
    input logic [HASH_PROFILES-1:0] hash_good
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
      .pass_enable(1'b0),
      .slot_in  (slot_in),
      .slot_out (slot_out),
      .match_req(match_req),
      .match_rsp(match_rsp),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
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

  // hash profiles pass their parity and membership checks, which come before the bounds
  assume property (@(posedge clk) hash_good == '1);
  assume property (@(posedge clk) hash_member == '1);

  function automatic int unsigned length_bytes(logic [2:0] field_bytes);
    if (field_bytes == 3'd0) return 1;
    if (field_bytes > 3'd4) return 4;
    return int'(field_bytes);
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
  logic  [WIDE_W-1:0] min_end;
  logic  [WIDE_W-1:0] window_end;
  logic               passed;

  assign node         = shadow[2];
  assign processed    = started && node.valid && node.running;
  assign min_end      = WIDE_W'(node.cursor) + WIDE_W'(node.desc.min_len);
  assign window_end   = WIDE_W'(node.win_len);
  assign passed       = slot_out.hdr_count != node.hdr_count;

  // a minimum that passes the window of a packet not held whole ends the walk with truncation
  assert property (@(posedge clk) !processed || node.whole || (min_end <= window_end) ||
                   ((slot_out.exc == EXC_TRUNCATED) && !slot_out.running && !passed));

  // a packet held whole gets the length code instead
  assert property (@(posedge clk) !processed || !node.whole || (min_end <= window_end) ||
                   ((slot_out.exc == EXC_LENGTH) && !slot_out.running && !passed));

endmodule
