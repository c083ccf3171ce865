module rpe_csum_range
  import rpe_pkg::*;
#(
    parameter int RANGES = 1,
    parameter int CONSTANTS = 1,
    parameter int FIRST_WORDS = 12,
    parameter int BOUND_W = CURSOR_W + 1
) (
    input logic clk,
    input logic advance,

    input logic [ WINDOW_W-1:0]              window,
    input logic [   RANGES-1:0][BOUND_W-1:0] start,
    input logic [   RANGES-1:0][BOUND_W-1:0] stop,
    input logic [   RANGES-1:0]              swap,
    input logic [   RANGES-1:0]              negate,
    input logic [CONSTANTS-1:0][ CSUM_W-1:0] constants,

    output logic [CSUM_W-1:0] sum
);

  localparam int WORDS = WINDOW_BYTES / 2;
  localparam int INPUTS = RANGES * WORDS + CONSTANTS;

  function automatic logic covers(input logic [BOUND_W-1:0] position,
                                  input logic [BOUND_W-1:0] first, input logic [BOUND_W-1:0] last);
    return (position >= first) && (position < last);
  endfunction

  // byte masks from the bounds, words in window alignment or swapped
  // a negated range adds the complement of every word it touches, which subtracts its sum
  logic [INPUTS-1:0][CSUM_W-1:0] words;

  always_comb begin
    logic [7:0] high;
    logic [7:0] low;
    logic       high_in;
    logic       low_in;
    words = '0;
    for (int r = 0; r < RANGES; r++) begin
      for (int w = 0; w < WORDS; w++) begin
        high_in = covers(BOUND_W'(2 * w), start[r], stop[r]);
        low_in = covers(BOUND_W'(2 * w + 1), start[r], stop[r]);
        high = high_in ? window[16*w+:8] : 8'h00;
        low = low_in ? window[16*w+8+:8] : 8'h00;
        words[r*WORDS+w] = swap[r] ? {low, high} : {high, low};
        if (negate[r] && (high_in || low_in)) begin
          words[r*WORDS+w] = ~words[r*WORDS+w];
        end
      end
    end
    for (int c = 0; c < CONSTANTS; c++) begin
      words[RANGES*WORDS+c] = constants[c];
    end
  end

  // first cycle, the bulk of the tree
  logic [FIRST_WORDS-1:0][CSUM_W-1:0] first_words;
  logic [FIRST_WORDS-1:0][CSUM_W-1:0] first_q;

  rpe_csum_compress #(
      .INPUTS (INPUTS),
      .OUTPUTS(FIRST_WORDS)
  ) u_first (
      .in_words (words),
      .out_words(first_words)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      first_q <= first_words;
    end
  end

  // second cycle, down to a sum and a carry word
  logic [1:0][CSUM_W-1:0] pair;
  logic [1:0][CSUM_W-1:0] pair_q;

  rpe_csum_compress #(
      .INPUTS (FIRST_WORDS),
      .OUTPUTS(2)
  ) u_second (
      .in_words (first_q),
      .out_words(pair)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      pair_q <= pair;
    end
  end

  // third cycle, end-around carry add. the result is 0 only when every word was 0, so it is
  // the folded sum itself
  logic [CSUM_W:0] total;

  assign total = {1'b0, pair_q[0]} + {1'b0, pair_q[1]};

  always_ff @(posedge clk) begin
    if (advance) begin
      sum <= total[CSUM_W-1:0] + CSUM_W'(total[CSUM_W]);
    end
  end

endmodule
