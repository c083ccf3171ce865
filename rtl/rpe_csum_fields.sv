module rpe_csum_fields
  import rpe_pkg::*;
(
    input  logic       [             7:2][7:0] head,
    input  csum_kind_e                         kind,
    input  logic       [PKT_CURSOR_W-1:0]      cursor,
    input  logic       [             7:0]      min_len,
    input  logic                               ip_valid,
    input  logic       [    IP_END_W-1:0]      ip_end,
    output logic       [    IP_END_W-1:0]      end_sum,
    output logic                               fragmented,
    output logic                               segments_left,
    output logic                               udp_short,
    output logic                               payload_zero,
    output logic                               sum_zero,
    output logic                               ip_short
);

  localparam int IPV6_FIXED = 40;
  localparam int UDP_HEADER = 8;

  logic [          15:0] total_length;
  logic [          15:0] payload_length;
  logic [          15:0] word_six;
  logic [PKT_CURSOR_W:0] end_base;
  logic [  IP_END_W-1:0] min_end;

  assign total_length = {head[2], head[3]};
  assign payload_length = {head[4], head[5]};
  assign word_six = {head[6], head[7]};

  // ip end, or the udp range end from the same adder, as packet offsets
  assign end_base = {1'b0, cursor} +
      ((kind == CSUM_IPV6) ? (PKT_CURSOR_W + 1)'(IPV6_FIXED) : '0);
  assign end_sum = IP_END_W'(end_base) +
      IP_END_W'((kind == CSUM_IPV4) ? total_length : payload_length);

  // ipv4 flags and fragment offset share the word at 6 with the udp checksum
  assign fragmented = (word_six[13:0] != '0);
  assign sum_zero = (word_six == '0);
  assign segments_left = (head[3] != '0);
  assign udp_short = (payload_length < 16'(UDP_HEADER));
  assign payload_zero = (payload_length == '0);

  // current layer ends before the l4 minimum header
  assign min_end = IP_END_W'(cursor) + IP_END_W'(min_len);
  assign ip_short = ip_valid && (ip_end < min_end);

endmodule
