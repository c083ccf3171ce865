module rpe_csum_compress
  import rpe_pkg::*;
#(
    parameter int INPUTS  = 3,
    parameter int OUTPUTS = 2
) (
    input  logic [ INPUTS-1:0][CSUM_W-1:0] in_words,
    output logic [OUTPUTS-1:0][CSUM_W-1:0] out_words
);

  // every level turns each group of three words into two and passes the rest on
  function automatic int reduced(input int count);
    return count - count / 3;
  endfunction

  function automatic int level_count(input int count);
    int levels;
    int left;
    levels = 0;
    left   = count;
    while (left > OUTPUTS) begin
      left   = reduced(left);
      levels = levels + 1;
    end
    return levels;
  endfunction

  function automatic int words_at(input int level);
    int left;
    left = INPUTS;
    for (int l = 0; l < level; l++) begin
      left = reduced(left);
    end
    return left;
  endfunction

  localparam int LEVELS = level_count(INPUTS);
  localparam int LAST = words_at(LEVELS);

  if (OUTPUTS < 2) begin : g_outputs_check
    $error("rpe_csum_compress needs at least two outputs");
  end

  // carry-save levels with the carry out of bit 15 wrapped into bit 0, which keeps every word
  // 16 bits wide and the ones' complement value of the total unchanged
  always_comb begin
    logic [INPUTS-1:0][CSUM_W-1:0] level_words;
    logic [INPUTS-1:0][CSUM_W-1:0] next_words;
    logic [CSUM_W-1:0] first;
    logic [CSUM_W-1:0] second;
    logic [CSUM_W-1:0] third;
    logic [CSUM_W-1:0] majority;
    level_words = in_words;
    next_words  = '0;
    first       = '0;
    second      = '0;
    third       = '0;
    majority    = '0;
    for (int l = 0; l < LEVELS; l++) begin
      next_words = '0;
      for (int g = 0; g < words_at(l) / 3; g++) begin
        first = level_words[3*g];
        second = level_words[3*g+1];
        third = level_words[3*g+2];
        majority = (first & second) | (first & third) | (second & third);
        next_words[2*g] = first ^ second ^ third;
        next_words[2*g+1] = {majority[CSUM_W-2:0], majority[CSUM_W-1]};
      end
      for (int r = 0; r < words_at(l) % 3; r++) begin
        next_words[2*(words_at(l)/3)+r] = level_words[3*(words_at(l)/3)+r];
      end
      level_words = next_words;
    end

    out_words = '0;
    for (int i = 0; i < LAST; i++) begin
      out_words[i] = level_words[i];
    end
  end

endmodule
