module rpe_seg_sum
  import rpe_pkg::*;
#(
    parameter int LAG = 3
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic                                 beat_valid,
    input logic [                   BEAT_W-1:0] beat_data,
    input logic [SEGMENTS-1:0]                  beat_eop,
    input logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] beat_count,

    output logic                            sum_valid,
    output logic [SEGMENTS-1:0][CSUM_W-1:0] sum
);

  localparam int SEG_W = SEG_BYTES * 8;
  localparam int WORDS = SEG_BYTES / 2;
  localparam int GROUP_WORDS = 8;
  localparam int GROUPS = WORDS / GROUP_WORDS;
  localparam int GROUP_W = CSUM_W + $clog2(GROUP_WORDS);
  localparam int TOTAL_W = GROUP_W + $clog2(GROUPS);

  if (LAG != 3 || GROUPS * GROUP_WORDS != WORDS) begin : g_lag_check
    $error("rpe_seg_sum: the sum takes three cycles over eight groups of eight words");
  end

  function automatic logic [GROUP_W-1:0] group_total(
      input logic [GROUP_WORDS-1:0][CSUM_W-1:0] words);
    logic [GROUP_WORDS-1:0][GROUP_W-1:0] level;
    for (int i = 0; i < GROUP_WORDS; i++) begin
      level[i] = GROUP_W'(words[i]);
    end
    for (int width = GROUP_WORDS / 2; width > 0; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [TOTAL_W-1:0] segment_total(
      input logic [GROUPS-1:0][GROUP_W-1:0] groups);
    logic [GROUPS-1:0][TOTAL_W-1:0] level;
    for (int i = 0; i < GROUPS; i++) begin
      level[i] = TOTAL_W'(groups[i]);
    end
    for (int width = GROUPS / 2; width > 0; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // words in packet order, the byte at the even offset high
  // a count above 128 keeps every byte, because no byte index reaches it
  logic [SEGMENTS-1:0][WORDS-1:0][CSUM_W-1:0] words;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int w = 0; w < WORDS; w++) begin
        for (int b = 0; b < 2; b++) begin
          if (!beat_eop[s] || (beat_count[s] == '0) || ((2 * w + b) < int'(beat_count[s]))) begin
            words[s][w][8*(1-b)+:8] = beat_data[s*SEG_W+8*(2*w+b)+:8];
          end else begin
            words[s][w][8*(1-b)+:8] = '0;
          end
        end
      end
    end
  end

  // cycle 1: eight group sums per segment
  logic                                        group_valid;
  logic [SEGMENTS-1:0][  GROUPS-1:0][GROUP_W-1:0] group_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else if (advance) begin
      group_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        for (int g = 0; g < GROUPS; g++) begin
          group_sum[s][g] <= group_total(words[s][g*GROUP_WORDS+:GROUP_WORDS]);
        end
      end
    end
  end

  // cycle 2: segment total, carries not yet folded
  logic                              total_valid;
  logic [SEGMENTS-1:0][TOTAL_W-1:0] total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_valid <= 1'b0;
    end else if (advance) begin
      total_valid <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        total[s] <= segment_total(group_sum[s]);
      end
    end
  end

  // cycle 3: end-around carry, twice
  // the second add cannot carry again, because a first carry leaves at most 0x3e below it
  logic [SEGMENTS-1:0][CSUM_W:0] once;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      once[s] = (CSUM_W + 1)'(total[s][CSUM_W-1:0]) + (CSUM_W + 1)'(total[s][TOTAL_W-1:CSUM_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else if (advance) begin
      sum_valid <= total_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        sum[s] <= once[s][CSUM_W-1:0] + CSUM_W'(once[s][CSUM_W]);
      end
    end
  end

endmodule
