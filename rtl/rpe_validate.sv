module rpe_validate
  import rpe_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // each validator reads its own fields of the view and of the ip layer
    input  logic       [            39:0][7:0] head,
    input  validator_e                         validator,
    input  logic       [PKT_CURSOR_W-1:0]      packet_cursor,
    input  ip_layer_t                          ip,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               whole,
    input  logic       [PKT_CURSOR_W-1:0]      packet_end,
    output logic                               fail,
    output logic       [      RULE_W-1:0]      rule,
    output logic                               outer,
    output logic       [    IP_END_W-1:0]      ip_end
);

  localparam logic [3:0] IPV4_VERSION = 4'd4;
  localparam logic [3:0] IPV6_VERSION = 4'd6;
  localparam logic [3:0] MIN_IHL = 4'd5;
  localparam logic [3:0] MIN_DATA_OFFSET = 4'd5;
  localparam int IPV6_FIXED = 40;
  localparam logic [15:0] UDP_HEADER = 16'd8;
  localparam logic [7:0] MULTICAST = 8'hff;
  localparam logic [7:0] VXLAN_I_FLAG = 8'h08;

  logic [           3:0] ihl;
  logic [           3:0] data_offset;
  logic [          15:0] total_length;
  logic [          15:0] length_word;
  logic                  length_zero;
  logic                  ip_validator;
  logic [PKT_CURSOR_W:0] end_base;
  logic [  IP_END_W-1:0] end_length;
  logic [  IP_END_W-1:0] end_sum;
  logic                  end_usable;
  logic                  past_layer;
  logic                  past_packet;
  logic                  ip_end_fail;
  logic                  source_bad;
  logic                  destination_bad;
  logic                  udp_exempt;
  logic                  vxlan_reserved;

  // header fields
  assign ihl = head[0][3:0];
  assign data_offset = head[12][7:4];
  assign total_length = {head[2], head[3]};
  // ipv6 payload length and udp length share bytes 4 and 5
  assign length_word = {head[4], head[5]};
  assign length_zero = (length_word == '0);

  // own end, one add from the node's packet offset
  assign ip_validator = (validator == VALID_IPV4) || (validator == VALID_IPV6);
  assign end_base = {1'b0, packet_cursor} +
      ((validator == VALID_IPV6) ? (PKT_CURSOR_W + 1)'(IPV6_FIXED) : '0);

  always_comb begin
    unique case (validator)
      VALID_IPV4: end_length = IP_END_W'(total_length);
      VALID_IPV6, VALID_UDP: end_length = IP_END_W'(length_word);
      VALID_TCP: end_length = IP_END_W'({data_offset, 2'b00});
      default: end_length = '0;
    endcase
  end

  assign end_sum = IP_END_W'(end_base) + end_length;

  // enclosing layer end, or the packet end for an outermost layer held whole
  assign end_usable = ip.valid && !ip.fragmented && !ip.end_unknown;
  assign past_layer = end_usable && (end_sum > ip.ip_end);
  assign past_packet = whole && (end_sum > IP_END_W'(packet_end));
  assign ip_end_fail = ip.valid ? past_layer : past_packet;

  // ipv6 addresses
  assign source_bad = (head[8] == MULTICAST) || ((head[22:8] == '0) && (head[23] == 8'd1));
  assign destination_bad = ((head[38:24] == '0) && (head[39] == 8'd1)) ||
      ((head[24] == MULTICAST) && (head[25][3:1] == '0));

  // a zero udp length over ipv6 defers to the ip payload length
  assign udp_exempt = ip.valid && ip.ipv6 && length_zero;

  assign vxlan_reserved = ((head[0] & ~VXLAN_I_FLAG) != '0) || (head[3:1] != '0) || (head[7] != '0);

  // first failing rule
  always_comb begin
    rule = RULE_NONE;
    unique case (validator)
      VALID_IPV4: begin
        if (head[0][7:4] != IPV4_VERSION) begin
          rule = RULE_IPV4_VERSION;
        end else if (ihl < MIN_IHL) begin
          rule = RULE_IPV4_IHL;
        end else if (total_length < {10'd0, ihl, 2'b00}) begin
          rule = RULE_IPV4_TOTAL_LENGTH;
        end else if (ip_end_fail) begin
          rule = RULE_IPV4_END;
        end
      end
      VALID_IPV6: begin
        if (head[0][7:4] != IPV6_VERSION) begin
          rule = RULE_IPV6_VERSION;
        end else if (source_bad) begin
          rule = RULE_IPV6_SOURCE;
        end else if (destination_bad) begin
          rule = RULE_IPV6_DESTINATION;
        end else if (!length_zero && ip_end_fail) begin
          rule = RULE_IPV6_END;
        end
      end
      VALID_TCP: begin
        if (data_offset < MIN_DATA_OFFSET) begin
          rule = RULE_TCP_OFFSET;
        end else if (past_layer) begin
          rule = RULE_TCP_END;
        end
      end
      VALID_UDP: begin
        if (udp_exempt) begin
          rule = RULE_NONE;
        end else if (length_word < UDP_HEADER) begin
          rule = RULE_UDP_LENGTH;
        end else if (past_layer) begin
          rule = RULE_UDP_END;
        end
      end
      VALID_GRE: begin
        if (head[1][2:0] != '0) begin
          rule = RULE_GRE_VERSION;
        end else if (head[0][6]) begin
          rule = RULE_GRE_ROUTING;
        end
      end
      VALID_VXLAN: begin
        if ((head[0] & VXLAN_I_FLAG) == '0) begin
          rule = RULE_VXLAN_FLAG;
        end else if (vxlan_reserved) begin
          rule = RULE_VXLAN_RESERVED;
        end
      end
      VALID_GENEVE: begin
        if (head[0][7:6] != '0) begin
          rule = RULE_GENEVE_VERSION;
        end
      end
      default: rule = RULE_NONE;
    endcase
  end

  assign fail = (rule != RULE_NONE);

  // outermost ip end of a packet not held whole, left to the packet length check at egress
  assign outer = ((validator == VALID_IPV4) || ((validator == VALID_IPV6) && !length_zero)) &&
      !ip.valid && !whole;
  assign ip_end = ip_validator ? end_sum : '0;

endmodule
