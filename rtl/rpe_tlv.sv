module rpe_tlv
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic      [WINDOW_W-1:0] window,
    /* verilator lint_off UNUSEDSIGNAL */
    // the region's node, cursor and profile index stay with the lane
    input region_t                  region,
    /* verilator lint_on UNUSEDSIGNAL */
    input tlv_prof_t                prof,

    output tlv_result_t                    result,
    output logic        [REGION_BYTES-1:0] starts
);

  localparam int PTR_W = $clog2(REGION_BYTES + 1);
  localparam int LIMIT_W = $clog2(TLV_RECORDS + 1);
  localparam int SOURCE_END_W = 9;
  localparam logic [PTR_W-1:0] TERMINAL = PTR_W'(REGION_BYTES);

  // position REGION_BYTES is the terminal and points to itself
  typedef logic [REGION_BYTES:0][PTR_W-1:0] jump_t;
  typedef logic [REGION_BYTES-1:0] reach_t;

  function automatic jump_t compose(jump_t jump);
    for (int p = 0; p <= REGION_BYTES; p++) begin
      compose[p] = jump[jump[p]];
    end
  endfunction

  // each reached position adds its decoded target through an OR tree, and the terminal decodes
  // to nothing
  function automatic reach_t widen(reach_t reached, jump_t jump);
    reach_t [REGION_BYTES-1:0] target;
    for (int p = 0; p < REGION_BYTES; p++) begin
      target[p] = reached[p] ? (reach_t'(1) << jump[p]) : '0;
    end
    for (int stride = 1; stride < REGION_BYTES; stride = stride * 2) begin
      for (int p = 0; p + stride < REGION_BYTES; p = p + 2 * stride) begin
        target[p] = target[p] | target[p+stride];
      end
    end
    widen = reached | target[0];
  endfunction

  // cycle 1, fetch
  logic      [REGION_BYTES-1:0][             7:0] bytes_c1;
  logic      [       PTR_W-1:0]                   region_end_c1;
  logic      [             2:0]                   header_bytes_c1;
  logic      [             2:0]                   min_length_c1;
  logic      [     LIMIT_W-1:0]                   limit_c1;
  logic      [   TLV_TYPES-1:0][SOURCE_END_W-1:0] source_end_c1;

  logic                                           valid_1;
  logic      [REGION_BYTES-1:0][             7:0] bytes_1;
  logic      [       PTR_W-1:0]                   region_end_1;
  tlv_prof_t                                      prof_1;
  logic      [             2:0]                   header_bytes_1;
  logic      [             2:0]                   min_length_1;
  logic      [     LIMIT_W-1:0]                   limit_1;
  logic      [   TLV_TYPES-1:0][SOURCE_END_W-1:0] source_end_1;
  logic      [             7:0]                   offset_1;
  logic      [     DEPTH_W-1:0]                   depth_1;

  rpe_hdr_view #(
      .SPAN(REGION_BYTES)
  ) u_fetch (
      .window(window),
      .cursor(CURSOR_W'(region.offset)),
      .view  (bytes_c1)
  );

  assign region_end_c1 = (region.length > 9'(REGION_BYTES)) ? TERMINAL : PTR_W'(region.length);
  assign header_bytes_c1 = 3'((prof.type_off > prof.len_off) ? prof.type_off : prof.len_off) + 3'd1;
  assign min_length_c1 = (prof.min_tlv == 3'd0) ? 3'd1 : prof.min_tlv;
  assign limit_c1 = ((prof.count_limit == 5'd0) || (int'(prof.count_limit) > TLV_RECORDS)) ?
      LIMIT_W'(TLV_RECORDS) : LIMIT_W'(prof.count_limit);

  // end of each type entry's source bytes, from the start of its TLV
  always_comb begin
    for (int t = 0; t < TLV_TYPES; t++) begin
      source_end_c1[t] = SOURCE_END_W'(prof.types[t].src_off) +
          SOURCE_END_W'(prof.types[t].len_m1) + SOURCE_END_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else if (advance) begin
      valid_1 <= region.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      bytes_1        <= bytes_c1;
      region_end_1   <= region_end_c1;
      prof_1         <= prof;
      header_bytes_1 <= header_bytes_c1;
      min_length_1   <= min_length_c1;
      limit_1        <= limit_c1;
      source_end_1   <= source_end_c1;
      offset_1       <= region.offset;
      depth_1        <= region.depth;
    end
  end

  // cycle 2, position table
  jump_t                      jump_c2;
  reach_t                     error_c2;
  record_t [REGION_BYTES-1:0] records_c2;

  logic                       valid_2;
  logic                       first_2;
  jump_t                      jump_2;
  reach_t                     error_2;
  record_t [REGION_BYTES-1:0] records_2;
  logic    [     LIMIT_W-1:0] limit_2;

  for (genvar p = 0; p < REGION_BYTES; p++) begin : g_position
    logic [3:0][7:0] head;

    // bytes past the fetched region read as zero
    always_comb begin
      for (int k = 0; k < 4; k++) begin
        head[k] = (p + k < REGION_BYTES) ? bytes_1[(p+k)%REGION_BYTES] : 8'h00;
      end
    end

    rpe_tlv_position #(
        .REGION_BYTES(REGION_BYTES),
        .POSITION    (p),
        .PTR_W       (PTR_W),
        .SOURCE_END_W(SOURCE_END_W)
    ) u_position (
        .head         (head),
        .region_end   (region_end_1),
        .prof         (prof_1),
        .header_bytes (header_bytes_1),
        .min_length   (min_length_1),
        .source_end   (source_end_1),
        .region_offset(offset_1),
        .depth        (depth_1),
        .next         (jump_c2[p]),
        .failed       (error_c2[p]),
        .record       (records_c2[p])
    );
  end

  assign jump_c2[REGION_BYTES] = TERMINAL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else if (advance) begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      first_2   <= region_end_1 != '0;
      jump_2    <= jump_c2;
      error_2   <= error_c2;
      records_2 <= records_c2;
      limit_2   <= limit_1;
    end
  end

  // cycle 3, steps of 1 and 2
  reach_t                     reached_c3;
  jump_t                      double_c3;
  jump_t                      jump_c3;

  logic                       valid_3;
  reach_t                     reached_3;
  jump_t                      jump_3;
  reach_t                     error_3;
  record_t [REGION_BYTES-1:0] records_3;
  logic    [     LIMIT_W-1:0] limit_3;

  assign double_c3  = compose(jump_2);
  assign jump_c3    = compose(double_c3);
  assign reached_c3 = widen(widen(reach_t'(first_2), jump_2), double_c3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else if (advance) begin
      valid_3 <= valid_2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      reached_3 <= reached_c3;
      jump_3    <= jump_c3;
      error_3   <= error_2;
      records_3 <= records_2;
      limit_3   <= limit_2;
    end
  end

  // cycle 4, steps of 4 and 8
  reach_t                     reached_c4;
  jump_t                      double_c4;
  jump_t                      jump_c4;

  logic                       valid_4;
  reach_t                     reached_4;
  jump_t                      jump_4;
  reach_t                     error_4;
  record_t [REGION_BYTES-1:0] records_4;
  logic    [     LIMIT_W-1:0] limit_4;

  assign double_c4  = compose(jump_3);
  assign jump_c4    = compose(double_c4);
  assign reached_c4 = widen(widen(reached_3, jump_3), double_c4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
    end else if (advance) begin
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      reached_4 <= reached_c4;
      jump_4    <= jump_c4;
      error_4   <= error_3;
      records_4 <= records_3;
      limit_4   <= limit_3;
    end
  end

  // cycle 5, steps of 16 and 32
  reach_t                     reached_c5;
  jump_t                      double_c5;

  logic                       valid_5;
  reach_t                     reached_5;
  reach_t                     error_5;
  record_t [REGION_BYTES-1:0] records_5;
  logic    [     LIMIT_W-1:0] limit_5;

  assign double_c5  = compose(jump_4);
  assign reached_c5 = widen(widen(reached_4, jump_4), double_c5);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_5 <= 1'b0;
    end else if (advance) begin
      valid_5 <= valid_4;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      reached_5 <= reached_c5;
      error_5   <= error_4;
      records_5 <= records_4;
      limit_5   <= limit_4;
    end
  end

  // cycle 6, ranks, limit, first error and records
  logic    [REGION_BYTES-1:0] starts_c6;
  exc_e                       exc_c6;
  record_t [ TLV_RECORDS-1:0] records_c6;

  logic                       valid_6;
  logic    [REGION_BYTES-1:0] starts_6;
  exc_e                       exc_6;
  record_t [ TLV_RECORDS-1:0] records_6;

  rpe_tlv_collect #(
      .REGION_BYTES(REGION_BYTES),
      .LIMIT_W     (LIMIT_W)
  ) u_collect (
      .reached(reached_5),
      .error  (error_5),
      .records(records_5),
      .limit  (limit_5),
      .starts (starts_c6),
      .exc    (exc_c6),
      .ordered(records_c6)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_6 <= 1'b0;
    end else if (advance) begin
      valid_6 <= valid_5;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      starts_6  <= starts_c6;
      exc_6     <= exc_c6;
      records_6 <= records_c6;
    end
  end

  // outputs are forced to zero without a result, because the data registers are not
  // reset
  always_comb begin
    result = '0;
    starts = '0;
    if (valid_6) begin
      result.valid   = 1'b1;
      result.exc     = exc_6;
      result.records = records_6;
      starts         = starts_6;
    end
  end

endmodule
