module rpe_flag_fields
  import rpe_pkg::*;
#(
    parameter int SPAN  = VIEW_BYTES,
    parameter int SUM_W = 8
) (
    input  logic       [ SPAN-1:0][      7:0]            view,
    input  logic                                         enable,
    input  flag_prof_t                                   profile,
    input  logic       [RULES-1:0][      2:0]            rule_flag,
    output logic       [RULES-1:0]                       rule_present,
    output logic       [      1:0][SUM_W-1:0]            total,
    output logic       [RULES-1:0][      1:0][SUM_W-1:0] offset
);

  logic [     15:0]                       word;
  logic [FLAGS-1:0]                       present;
  logic [FLAGS-1:0][SUM_W-1:0]            size;
  logic [FLAGS-1:0][SUM_W-1:0]            present_size;
  logic [RULES-1:0][FLAGS-1:0][SUM_W-1:0] below_size;

  function automatic logic [1:0][SUM_W-1:0] add3(
      input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b, input logic [SUM_W-1:0] c);
    add3[0] = a ^ b ^ c;
    add3[1] = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // eight terms to sum and carry in four levels
  function automatic logic [1:0][SUM_W-1:0] carry_save(input logic [FLAGS-1:0][SUM_W-1:0] term);
    logic [1:0][SUM_W-1:0] first;
    logic [1:0][SUM_W-1:0] second;
    logic [1:0][SUM_W-1:0] third;
    logic [1:0][SUM_W-1:0] fourth;
    logic [1:0][SUM_W-1:0] fifth;
    first  = add3(term[0], term[1], term[2]);
    second = add3(term[3], term[4], term[5]);
    third  = add3(first[0], first[1], second[0]);
    fourth = add3(second[1], term[6], term[7]);
    fifth  = add3(third[0], third[1], fourth[0]);
    return add3(fifth[0], fifth[1], fourth[1]);
  endfunction

  // flags word, big-endian
  assign word = {view[int'(profile.word_off)], view[int'(profile.word_off)+1]};

  always_comb begin
    for (int i = 0; i < FLAGS; i++) begin
      present[i] = enable && profile.flag[i].enable &&
          ((word & profile.flag[i].mask) == profile.flag[i].value);
      size[i] = SUM_W'(profile.flag[i].size);
      present_size[i] = present[i] ? size[i] : '0;
    end
  end

  // offsets stay in carry-save form for the length adders of the next cycle, to keep carry
  // chains off the presence path
  always_comb begin
    for (int r = 0; r < RULES; r++) begin
      rule_present[r] = present[rule_flag[r]];
      for (int i = 0; i < FLAGS; i++) begin
        below_size[r][i] = (3'(i) < rule_flag[r]) ? present_size[i] : '0;
      end
      offset[r] = carry_save(below_size[r]);
    end
  end

  assign total = carry_save(present_size);

endmodule
