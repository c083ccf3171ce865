module rpe_rule_records
  import rpe_pkg::*;
(
    input  rule_t   [       RULES-1:0]                rule,
    input  logic                                      passed,
    input  logic    [    CURSOR_W-1:0]                cursor,
    input  logic    [PKT_CURSOR_W-1:0]                packet_cursor,
    input  logic    [   WIN_LEN_W-1:0]                header_len,
    input  logic    [      NODE_W-1:0]                node_id,
    input  logic    [    COUNTERS-1:0][COUNTER_W-1:0] count,
    input  logic    [     DEPTH_W-1:0]                depth,
    input  logic    [       RULES-1:0][ CURSOR_W-1:0] field_start,
    input  logic    [       RULES-1:0]                flag_present,
    output record_t [       RULES-1:0]                record
);

  always_comb begin
    for (int r = 0; r < RULES; r++) begin
      record[r] = '0;
      if (passed && rule[r].enable && (rule[r].source != SRC_NONE) &&
          ((rule[r].source != SRC_FLAG) || flag_present[r])) begin
        record[r].valid     = 1'b1;
        record[r].frame     = rule[r].frame;
        record[r].depth     = depth;
        record[r].md_off    = rule[r].md_off;
        record[r].len_m1    = rule[r].len_m1;
        record[r].immediate = (rule[r].source != SRC_HEADER) && (rule[r].source != SRC_FLAG);
        unique case (rule[r].source)
          SRC_HEADER:  record[r].source = MD_IMM_W'(cursor) + MD_IMM_W'(rule[r].arg[7:0]);
          SRC_FLAG:    record[r].source = MD_IMM_W'(field_start[r]);
          SRC_OFFSET:  record[r].source = MD_IMM_W'(packet_cursor);
          SRC_LENGTH:  record[r].source = MD_IMM_W'(header_len);
          SRC_NODE:    record[r].source = MD_IMM_W'(node_id);
          SRC_COUNTER: record[r].source = MD_IMM_W'(count[rule[r].arg[1:0]]);
          default:     record[r].source = rule[r].arg;
        endcase
      end
    end
  end

endmodule
