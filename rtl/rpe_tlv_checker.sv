module rpe_tlv_checker
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES,
    parameter int PTR_W = $clog2(REGION_BYTES + 1),
    parameter int LIMIT_W = $clog2(TLV_RECORDS + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           advance,
    input logic                           region_valid,
    input logic        [             7:0] region_offset,
    input logic        [             8:0] region_length,
    input logic        [     DEPTH_W-1:0] region_depth,
    input logic        [             4:0] count_limit,
    input tlv_result_t                    result,
    input logic        [REGION_BYTES-1:0] starts,

    // position tables of cycles 2 to 4, and the walk input of cycle 5
    input logic    [           2:0]                           table_valid,
    input logic    [           2:0][REGION_BYTES:0][PTR_W-1:0] jump_table,
    input logic                                               collect_valid,
    input logic    [REGION_BYTES-1:0]                         collect_error,
    input record_t [REGION_BYTES-1:0]                         collect_records,
    input logic    [     LIMIT_W-1:0]                         collect_limit
);

  localparam int COUNT_W = $clog2(REGION_BYTES + 1);

  function automatic logic [REGION_BYTES-1:0] collect_valid_records(
      record_t [REGION_BYTES-1:0] records);
    for (int p = 0; p < REGION_BYTES; p++) begin
      collect_valid_records[p] = records[p].valid;
    end
  endfunction

  // region shadow, one entry per unstalled cycle
  logic [LAT_TLV_ENGINE-1:0]              shadow_valid;
  logic [LAT_TLV_ENGINE-1:0][        7:0] shadow_offset;
  logic [LAT_TLV_ENGINE-1:0][        8:0] shadow_length;
  logic [LAT_TLV_ENGINE-1:0][DEPTH_W-1:0] shadow_depth;
  logic [LAT_TLV_ENGINE-1:0][        4:0] shadow_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else if (advance) begin
      shadow_valid <= {shadow_valid[LAT_TLV_ENGINE-2:0], region_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      shadow_offset <= {shadow_offset[LAT_TLV_ENGINE-2:0], region_offset};
      shadow_length <= {shadow_length[LAT_TLV_ENGINE-2:0], region_length};
      shadow_depth  <= {shadow_depth[LAT_TLV_ENGINE-2:0], region_depth};
      shadow_limit  <= {shadow_limit[LAT_TLV_ENGINE-2:0], count_limit};
    end
  end

  // figures of the region now at the output
  int                      limit;
  int                      count;
  int                      failing;
  logic [REGION_BYTES-1:0] outside;
  int                      tlv_first[TLV_RECORDS];
  int                      tlv_last [TLV_RECORDS];

  always_comb begin
    limit = int'(shadow_limit[LAT_TLV_ENGINE-1]);
    if ((limit == 0) || (limit > TLV_RECORDS)) begin
      limit = TLV_RECORDS;
    end
    count   = int'(COUNT_W'($countones(starts)));
    failing = (result.exc != EXC_NONE) ? 1 : 0;
    for (int p = 0; p < REGION_BYTES; p++) begin
      outside[p] = (p >= int'(shadow_length[LAT_TLV_ENGINE-1]));
    end
  end

  // window bytes of the TLV of each rank, which ends where the next one starts
  always_comb begin
    int rank;
    rank = 0;
    for (int r = 0; r < TLV_RECORDS; r++) begin
      tlv_first[r] = 0;
      tlv_last[r]  = int'(shadow_offset[LAT_TLV_ENGINE-1]) +
          int'(shadow_length[LAT_TLV_ENGINE-1]) - 1;
    end
    for (int p = 0; p < REGION_BYTES; p++) begin
      if (starts[p]) begin
        if (rank < TLV_RECORDS) begin
          tlv_first[rank] = int'(shadow_offset[LAT_TLV_ENGINE-1]) + p;
        end
        if ((rank > 0) && (rank <= TLV_RECORDS)) begin
          tlv_last[rank-1] = int'(shadow_offset[LAT_TLV_ENGINE-1]) + p - 1;
        end
        rank = rank + 1;
      end
    end
  end

  // every position table points forward or to the terminal, which points to itself, so that
  // each doubling step takes in a rising table
  function automatic logic rising(logic [REGION_BYTES:0][PTR_W-1:0] jump);
    rising = jump[REGION_BYTES] == PTR_W'(REGION_BYTES);
    for (int p = 0; p < REGION_BYTES; p++) begin
      if ((jump[p] <= PTR_W'(p)) || (jump[p] > PTR_W'(REGION_BYTES))) rising = 1'b0;
    end
  endfunction

  for (genvar c = 0; c < 3; c++) begin : g_table
    a_table_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_valid[c] |-> rising(jump_table[c]));
  end

  // the walk of cycle 6 takes a count limit of 1 to TLV_RECORDS and no record at a failing TLV
  a_collect_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      collect_valid |-> (collect_limit >= LIMIT_W'(1)) &&
      (collect_limit <= LIMIT_W'(TLV_RECORDS)) &&
      ((collect_error & collect_valid_records(collect_records)) == '0));

  a_region_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && region_valid |->
      (region_length != '0) && (int'(region_length) <= REGION_BYTES));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid == shadow_valid[LAT_TLV_ENGINE-1]);

  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(
      result
  ) && $stable(
      starts
  ));

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !result.valid |-> (result == '0) && (starts == '0));

  a_exc_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result.exc == EXC_NONE) || (result.exc == EXC_TLV_LENGTH) || (result.exc == EXC_TLV_LIMIT));

  a_first_start :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid |-> starts[0]);

  a_starts_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid |-> (starts & outside) == '0);

  a_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      result.valid |->
      (count <= limit + 1) && ((result.exc == EXC_TLV_LIMIT) == (count == limit + 1)));

  for (genvar r = 0; r < TLV_RECORDS; r++) begin : g_record
    // the failing start never makes a record
    a_record_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
        result.records[r].valid |-> (r < count - failing));

    a_record_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        result.records[r].valid |->
        (result.records[r].depth == shadow_depth[LAT_TLV_ENGINE-1]) &&
        !result.records[r].immediate);

    // a record reads only window bytes of its own TLV
    a_record_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        result.records[r].valid |->
        (int'(result.records[r].source) >= tlv_first[r]) &&
        (int'(result.records[r].source) + int'(result.records[r].len_m1) <= tlv_last[r]) &&
        (tlv_last[r] < WINDOW_BYTES));

    a_record_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !result.records[r].valid |-> (result.records[r] == '0));
  end

endmodule

bind rpe_tlv rpe_tlv_checker #(
    .REGION_BYTES(REGION_BYTES),
    .PTR_W       (PTR_W),
    .LIMIT_W     (LIMIT_W)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .advance        (advance),
    .region_valid   (region.valid),
    .region_offset  (region.offset),
    .region_length  (region.length),
    .region_depth   (region.depth),
    .count_limit    (prof.count_limit),
    .result         (result),
    .starts         (starts),
    .table_valid    ({valid_4, valid_3, valid_2}),
    .jump_table     ({jump_4, jump_3, jump_2}),
    .collect_valid  (valid_5),
    .collect_error  (error_5),
    .collect_records(records_5),
    .collect_limit  (limit_5)
);
