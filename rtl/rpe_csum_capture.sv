module rpe_csum_capture
  import rpe_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  csum_state_t                state,
    input  logic                       act,
    input  csum_kind_e                 kind,
    input  logic        [CURSOR_W-1:0] cursor,
    input  logic        [CURSOR_W-1:0] node_end,
    input  logic        [IP_END_W-1:0] end_sum,
    input  logic                       fragmented,
    input  logic                       segments_left,
    input  logic                       udp_short,
    input  logic                       payload_zero,
    input  logic                       sum_zero,
    input  logic                       ip_short,
    input  logic                       outer,
    input  logic        [IP_END_W-1:0] outer_end,
    output csum_state_t                state_next
);

  ip_layer_t  layer;
  ip4_check_t header_check;
  l4_check_t  l4_check;
  logic       l4_kind;
  logic       udp_long;
  logic       header_taken;
  logic       l4_taken;

  // new ip layer at this node, inside the slot's own window
  always_comb begin
    layer             = '0;
    layer.valid       = 1'b1;
    layer.ipv6        = (kind == CSUM_IPV6);
    layer.fragmented  = (kind == CSUM_IPV4) && fragmented;
    // a jumbogram's end is not in its header
    layer.end_unknown = (kind == CSUM_IPV6) && payload_zero;
    layer.cursor      = cursor;
    layer.ip_end      = end_sum;
  end

  always_comb begin
    header_check       = '0;
    header_check.valid = 1'b1;
    header_check.stage = STAGE_W'(STAGE);
    header_check.start = cursor;
    header_check.stop  = node_end;
  end

  // l4 check against the current layer, which is all zero when absent
  assign l4_kind = (kind == CSUM_TCP) || (kind == CSUM_UDP) || (kind == CSUM_ICMPV4) ||
      (kind == CSUM_ICMPV6);
  assign udp_long = (end_sum > state.ip.ip_end);

  always_comb begin
    l4_check = '0;
    l4_check.valid = 1'b1;
    l4_check.stage = STAGE_W'(STAGE);
    l4_check.kind = kind;
    l4_check.unverified = (state.ip.valid && (state.ip.fragmented || state.ip.unverifiable)) ||
        (!state.ip.valid && (kind != CSUM_ICMPV4)) || ip_short ||
        ((kind == CSUM_UDP) && (udp_short || udp_long));
    l4_check.no_sum = (kind == CSUM_UDP) && sum_zero;
    l4_check.to_end = (kind == CSUM_ICMPV4) && !state.ip.valid;
    l4_check.start = cursor;
    l4_check.range_end = (kind == CSUM_UDP) ? end_sum : state.ip.ip_end;
    l4_check.ip_valid = state.ip.valid;
    l4_check.ipv6 = state.ip.ipv6;
    l4_check.ip_cursor = state.ip.cursor;
    l4_check.ip_before_base = state.ip.before_base;
    l4_check.ip_addr_sum = state.ip.addr_sum;
  end

  // first free check of each kind, later nodes go unchecked
  always_comb begin
    state_next = state;
    header_taken = 1'b0;
    l4_taken = 1'b0;
    if (act) begin
      if ((kind == CSUM_IPV4) || (kind == CSUM_IPV6)) begin
        state_next.ip = layer;
      end
      if ((kind == CSUM_IPV6_FRAG) && state.ip.valid) begin
        state_next.ip.fragmented = 1'b1;
      end
      if ((kind == CSUM_IPV6_ROUTING) && state.ip.valid && segments_left) begin
        state_next.ip.unverifiable = 1'b1;
      end
      for (int i = 0; i < IP4_CHECKS; i++) begin
        if ((kind == CSUM_IPV4) && !header_taken && !state.ip4[i].valid) begin
          state_next.ip4[i] = header_check;
          header_taken = 1'b1;
        end
      end
      for (int i = 0; i < L4_CHECKS; i++) begin
        if (l4_kind && !l4_taken && !state.l4[i].valid) begin
          state_next.l4[i] = l4_check;
          l4_taken = 1'b1;
        end
      end
      if (outer && !state.outer.valid) begin
        state_next.outer.valid  = 1'b1;
        state_next.outer.stage  = STAGE_W'(STAGE);
        state_next.outer.ip_end = outer_end;
      end
    end
  end

endmodule
