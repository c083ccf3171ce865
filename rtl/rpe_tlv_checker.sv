module rpe_tlv_checker
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           advance,
    input logic                           region_valid,
    input logic        [             8:0] region_length,
    input logic        [     DEPTH_W-1:0] region_depth,
    input logic        [             4:0] count_limit,
    input tlv_result_t                    result,
    input logic        [REGION_BYTES-1:0] starts
);

  localparam int COUNT_W = $clog2(REGION_BYTES + 1);

  // region shadow, one entry per unstalled cycle
  logic [LAT_TLV_ENGINE-1:0]              shadow_valid;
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

    a_record_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !result.records[r].valid |-> (result.records[r] == '0));
  end

endmodule

bind rpe_tlv rpe_tlv_checker #(
    .REGION_BYTES(REGION_BYTES)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .region_valid (region.valid),
    .region_length(region.length),
    .region_depth (region.depth),
    .count_limit  (prof.count_limit),
    .result       (result),
    .starts       (starts)
);
