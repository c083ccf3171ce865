module rpe_pass_merge
  import rpe_pkg::*;
#(
    parameter int CHECK_AT = LAT_ASSEMBLE
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // second-pass walk beside the partial result of its head lane
    input logic                             valid,
    input status_t                          walk_status,
    input logic                             partial_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the walk fields of the partial are replaced by those of this lane
    input status_t                          partial_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input l4_part_t        [ L4_CHECKS-1:0] partial_l4,
    input ip_length_part_t                  partial_ip_length,
    input logic            [IP4_CHECKS-1:0] ip4_take,
    input logic            [ L4_CHECKS-1:0] l4_take,
    input logic                             outer_take,

    output logic    accept,
    output status_t status,

    // own checks of this lane, CHECK_AT cycles later
    input  ip4_result_e     [IP4_CHECKS-1:0] own_ip4,
    input  l4_part_t        [ L4_CHECKS-1:0] own_l4,
    input  ip_length_part_t                  own_ip_length,
    output ip4_result_e     [IP4_CHECKS-1:0] ip4,
    output l4_part_t        [ L4_CHECKS-1:0] l4,
    output ip_length_part_t                  ip_length
);

  localparam int STOP_W = CURSOR_W + 1;
  localparam int OFFSET_W = 9;

  typedef struct packed {
    logic                         accept;
    logic [IP4_CHECKS-1:0]        ip4_take;
    logic [L4_CHECKS-1:0]         l4_take;
    logic                         outer_take;
    ip4_result_e [IP4_CHECKS-1:0] ip4;
    l4_part_t [L4_CHECKS-1:0]     l4;
    ip_length_part_t              ip_length;
  } held_t;

  if (CHECK_AT < 1) begin : g_check_at
    $error("rpe_pass_merge needs the own checks at least one cycle after the status");
  end

  // a first-pass TLV stop leaves the partial final and the second pass is dropped
  assign accept = valid && partial_valid && partial_status.resumed;

  // walk fields from this lane at packet offsets, head fields from the head window
  always_comb begin
    logic [  STOP_W-1:0] stop;
    logic [OFFSET_W-1:0] offset;
    offset = '0;
    status = walk_status;
    status.win_len = partial_status.win_len;
    status.trunc = partial_status.trunc;
    status.mac_err = partial_status.mac_err;
    status.gap = partial_status.gap;
    status.full = partial_status.full;

    stop = STOP_W'(walk_status.resume_cursor) + STOP_W'(walk_status.stop_cursor);
    status.stop_cursor = stop[CURSOR_W-1:0];
    status.stop_cursor_hi = stop[CURSOR_W];

    for (int k = 0; k < STAGES; k++) begin
      if (walk_status.region_valid[k] && (STAGE_W'(k) >= walk_status.resume_stage)) begin
        offset = OFFSET_W'(walk_status.resume_cursor) + OFFSET_W'(walk_status.region[k].offset);
        status.region[k].offset = offset[7:0];
        status.region[k].offset_hi = offset[8];
      end
    end

    if (!accept) begin
      status = '0;
    end
  end

  // first-pass results wait for the checks of this lane
  held_t              held_in;
  held_t [CHECK_AT:1] held;

  always_comb begin
    held_in            = '0;
    held_in.accept     = accept;
    held_in.ip4_take   = ip4_take;
    held_in.l4_take    = l4_take;
    held_in.outer_take = outer_take;
    held_in.ip4        = partial_status.ext.ip4;
    held_in.l4         = partial_l4;
    held_in.ip_length  = partial_ip_length;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= CHECK_AT; i++) begin
        held[i].accept <= 1'b0;
      end
    end else if (advance) begin
      held[1] <= held_in;
      for (int i = 2; i <= CHECK_AT; i++) begin
        held[i] <= held[i-1];
      end
    end
  end

  // each check from the pass whose node took it
  always_comb begin
    ip4       = '0;
    l4        = '0;
    ip_length = '0;
    if (held[CHECK_AT].accept) begin
      for (int i = 0; i < IP4_CHECKS; i++) begin
        ip4[i] = held[CHECK_AT].ip4_take[i] ? held[CHECK_AT].ip4[i] : own_ip4[i];
      end
      for (int j = 0; j < L4_CHECKS; j++) begin
        l4[j] = held[CHECK_AT].l4_take[j] ? held[CHECK_AT].l4[j] : own_l4[j];
      end
      ip_length = held[CHECK_AT].outer_take ? held[CHECK_AT].ip_length : own_ip_length;
    end
  end

endmodule
