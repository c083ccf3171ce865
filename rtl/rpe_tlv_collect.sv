module rpe_tlv_collect
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES,
    parameter int LIMIT_W = $clog2(TLV_RECORDS + 1)
) (
    input  logic    [REGION_BYTES-1:0] reached,
    input  logic    [REGION_BYTES-1:0] error,
    input  record_t [REGION_BYTES-1:0] records,
    input  logic    [     LIMIT_W-1:0] limit,
    output logic    [REGION_BYTES-1:0] starts,
    output exc_e                       exc,
    output record_t [ TLV_RECORDS-1:0] ordered
);

  localparam int RANK_W = $clog2(REGION_BYTES + 1);
  localparam int LEVELS = $clog2(REGION_BYTES);
  localparam int RECORD_W = $bits(record_t);
  localparam int COMPARE_W = (RANK_W > LIMIT_W) ? RANK_W : LIMIT_W;

  // exclusive prefix count and prefix OR of failures, both log-depth
  // a TLV that fails its source bound keeps its pointer, and the positions it still reaches are
  // cut here
  logic [LEVELS:0][REGION_BYTES-1:0][RANK_W-1:0] partial;
  logic [LEVELS:0][REGION_BYTES-1:0] cut;
  logic [REGION_BYTES-1:0][RANK_W-1:0] rank;
  logic [REGION_BYTES-1:0] past_failure;
  logic [REGION_BYTES-1:0] live;

  assign partial[0][0] = '0;
  assign cut[0][0] = 1'b0;

  for (genvar p = 1; p < REGION_BYTES; p++) begin : g_first
    assign partial[0][p] = RANK_W'(reached[p-1]);
    assign cut[0][p] = reached[p-1] && error[p-1];
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar p = 0; p < REGION_BYTES; p++) begin : g_position
      if (p < (1 << level)) begin : g_copy
        assign partial[level+1][p] = partial[level][p];
        assign cut[level+1][p] = cut[level][p];
      end else begin : g_add
        assign partial[level+1][p] = partial[level][p] + partial[level][p-(1<<level)];
        assign cut[level+1][p] = cut[level][p] || cut[level][p-(1<<level)];
      end
    end
  end

  assign rank = partial[LEVELS];
  assign past_failure = cut[LEVELS];
  assign live = reached & ~past_failure;

  // starts up to the one that meets the limit
  logic [REGION_BYTES-1:0] over_limit;
  logic [REGION_BYTES-1:0] bad_length;

  always_comb begin
    for (int p = 0; p < REGION_BYTES; p++) begin
      starts[p]     = live[p] && (COMPARE_W'(rank[p]) <= COMPARE_W'(limit));
      over_limit[p] = live[p] && (COMPARE_W'(rank[p]) == COMPARE_W'(limit));
      bad_length[p] = live[p] && error[p] && (COMPARE_W'(rank[p]) < COMPARE_W'(limit));
    end
  end

  // a start at the limit fails before its own length is looked at
  always_comb begin
    if (|over_limit) begin
      exc = EXC_TLV_LIMIT;
    end else if (|bad_length) begin
      exc = EXC_TLV_LENGTH;
    end else begin
      exc = EXC_NONE;
    end
  end

  // records by rank, one-hot select per rank and bit
  logic [TLV_RECORDS-1:0][REGION_BYTES-1:0] select;
  logic [RECORD_W-1:0][REGION_BYTES-1:0] column;

  always_comb begin
    for (int r = 0; r < TLV_RECORDS; r++) begin
      for (int p = 0; p < REGION_BYTES; p++) begin
        select[r][p] = live[p] && records[p].valid && (COMPARE_W'(rank[p]) == COMPARE_W'(r)) &&
            (COMPARE_W'(r) < COMPARE_W'(limit));
      end
    end
    for (int b = 0; b < RECORD_W; b++) begin
      for (int p = 0; p < REGION_BYTES; p++) begin
        column[b][p] = records[p][b];
      end
    end
    for (int r = 0; r < TLV_RECORDS; r++) begin
      for (int b = 0; b < RECORD_W; b++) begin
        ordered[r][b] = |(select[r] & column[b]);
      end
    end
  end

endmodule
