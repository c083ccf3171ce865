module rpe_flag_fields
  import rpe_pkg::*;
#(
    parameter int SPAN = VIEW_BYTES
) (
    input  logic       [ SPAN-1:0][7:0] view,
    input  logic                        enable,
    input  flag_prof_t                  profile,
    output logic       [FLAGS-1:0]      present,
    output logic       [      7:0]      total,
    output logic       [FLAGS-1:0][7:0] offset
);

  localparam int LEVELS = $clog2(FLAGS);

  logic [15:0] word;
  logic [LEVELS:0][FLAGS-1:0][7:0] running_sum;

  // flags word, big-endian
  assign word = {view[int'(profile.word_off)], view[int'(profile.word_off)+1]};

  always_comb begin
    for (int i = 0; i < FLAGS; i++) begin
      present[i] = enable && profile.flag[i].enable &&
          ((word & profile.flag[i].mask) == profile.flag[i].value);
    end
  end

  // inclusive prefix sums of the present sizes, log depth
  always_comb begin
    for (int i = 0; i < FLAGS; i++) begin
      running_sum[0][i] = present[i] ? 8'(profile.flag[i].size) : 8'h00;
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    for (genvar i = 0; i < FLAGS; i++) begin : g_flag
      if (i >= (1 << (level - 1))) begin : g_add
        assign running_sum[level][i] = running_sum[level-1][i] +
            running_sum[level-1][i-(1<<(level-1))];
      end else begin : g_copy
        assign running_sum[level][i] = running_sum[level-1][i];
      end
    end
  end

  always_comb begin
    offset[0] = 8'h00;
    for (int i = 1; i < FLAGS; i++) begin
      offset[i] = running_sum[LEVELS][i-1];
    end
  end

  assign total = running_sum[LEVELS][FLAGS-1];

endmodule
