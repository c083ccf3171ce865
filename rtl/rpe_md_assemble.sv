module rpe_md_assemble
  import rpe_pkg::*;
#(
    parameter int GROUPS = STAGES,
    parameter int GROUP_RECORDS = RULES,
    parameter int PARTS = 4,
    parameter int ENGINES = TLV_ENGINES,
    parameter int ENGINE_RECORDS = TLV_RECORDS,
    parameter int AREA_W = $clog2(MD_FRAMES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic               valid_in,
    input status_t            status_in,
    input logic    [MD_W-1:0] initial_block,

    // stop point and region order
    input logic [ GROUPS-1:0]             group_keep,
    input logic [ENGINES-1:0][GROUPS-1:0] group_after,
    input logic [ENGINES-1:0]             engine_keep,

    // rule records in walk order, group k holds the rules of the node at stage k
    input logic [GROUPS*GROUP_RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] rule_data,
    input logic [GROUPS*GROUP_RECORDS-1:0][MD_AREA_BYTES-1:0]      rule_enable,
    input logic [GROUPS*GROUP_RECORDS-1:0][       AREA_W-1:0]      rule_select,

    // tlv records of each engine in region order
    input logic [ENGINES*ENGINE_RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] tlv_data,
    input logic [ENGINES*ENGINE_RECORDS-1:0][MD_AREA_BYTES-1:0]      tlv_enable,
    input logic [ENGINES*ENGINE_RECORDS-1:0][       AREA_W-1:0]      tlv_select,

    output lane_out_t out
);

  localparam int RECORDS = GROUPS * GROUP_RECORDS;
  localparam int PART_RECORDS = (RECORDS + PARTS - 1) / PARTS;

  typedef logic [MD_BYTES-1:0][7:0] block_t;
  typedef logic [MD_BYTES-1:0] mask_t;

  // first cycle, merge within each part of the rule records and within each region
  block_t  [  PARTS-1:0]              part_data;
  mask_t   [  PARTS-1:0]              part_enable;
  mask_t   [  PARTS-1:0][ENGINES-1:0] part_after;
  block_t  [ENGINES-1:0]              region_data;
  mask_t   [ENGINES-1:0]              region_enable;
  logic                               part_valid;
  status_t                            part_status;
  block_t                             part_initial;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    logic   [PART_RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] leaf_data;
    logic   [PART_RECORDS-1:0][MD_AREA_BYTES-1:0]      leaf_enable;
    logic   [PART_RECORDS-1:0][       AREA_W-1:0]      leaf_select;
    logic   [PART_RECORDS-1:0]                         leaf_keep;
    logic   [PART_RECORDS-1:0][        ENGINES:0]      leaf_mark;
    block_t                                            merged;
    mask_t  [       ENGINES:0]                         marked;

    // mark 0 collects every written byte, mark e + 1 those written after region e
    always_comb begin
      for (int i = 0; i < PART_RECORDS; i++) begin
        leaf_data[i]   = '0;
        leaf_enable[i] = '0;
        leaf_select[i] = '0;
        leaf_keep[i]   = 1'b0;
        leaf_mark[i]   = '0;
        if (p * PART_RECORDS + i < RECORDS) begin
          leaf_data[i]    = rule_data[p*PART_RECORDS+i];
          leaf_enable[i]  = rule_enable[p*PART_RECORDS+i];
          leaf_select[i]  = rule_select[p*PART_RECORDS+i];
          leaf_keep[i]    = group_keep[(p*PART_RECORDS+i)/GROUP_RECORDS];
          leaf_mark[i][0] = 1'b1;
          for (int e = 0; e < ENGINES; e++) begin
            leaf_mark[i][e+1] = group_after[e][(p*PART_RECORDS+i)/GROUP_RECORDS];
          end
        end
      end
    end

    rpe_md_merge #(
        .LEAVES(PART_RECORDS),
        .MARKS (ENGINES + 1),
        .AREA_W(AREA_W)
    ) u_merge (
        .area_data  (leaf_data),
        .area_enable(leaf_enable),
        .area_select(leaf_select),
        .leaf_keep  (leaf_keep),
        .leaf_mark  (leaf_mark),
        .data       (merged),
        .marked     (marked)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        part_enable[p] <= '0;
        part_after[p]  <= '0;
      end else if (advance) begin
        part_enable[p] <= marked[0];
        part_after[p]  <= marked[ENGINES:1];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        part_data[p] <= merged;
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_region
    block_t merged;
    mask_t  marked;

    rpe_md_merge #(
        .LEAVES(ENGINE_RECORDS),
        .MARKS (1),
        .AREA_W(AREA_W)
    ) u_merge (
        .area_data  (tlv_data[e*ENGINE_RECORDS+:ENGINE_RECORDS]),
        .area_enable(tlv_enable[e*ENGINE_RECORDS+:ENGINE_RECORDS]),
        .area_select(tlv_select[e*ENGINE_RECORDS+:ENGINE_RECORDS]),
        .leaf_keep  ({ENGINE_RECORDS{engine_keep[e]}}),
        .leaf_mark  ('1),
        .data       (merged),
        .marked     (marked)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        region_enable[e] <= '0;
      end else if (advance) begin
        region_enable[e] <= marked;
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        region_data[e] <= merged;
      end
    end
  end

  // second cycle, merge the parts over the initial block
  block_t  merged;
  mask_t   [ENGINES-1:0] later;
  block_t  block_data;
  logic    block_valid;
  status_t block_status;

  // a region's record takes a byte unless a rule record of a later stage wrote it, and taking
  // the regions in walk order leaves the latest writer
  always_comb begin
    merged = part_initial;
    later  = '0;
    for (int p = 0; p < PARTS; p++) begin
      for (int b = 0; b < MD_BYTES; b++) begin
        if (part_enable[p][b]) begin
          merged[b] = part_data[p][b];
        end
        for (int e = 0; e < ENGINES; e++) begin
          later[e][b] = later[e][b] || part_after[p][e][b];
        end
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      for (int b = 0; b < MD_BYTES; b++) begin
        if (region_enable[e][b] && !later[e][b]) begin
          merged[b] = region_data[e][b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid  <= 1'b0;
      block_valid <= 1'b0;
    end else if (advance) begin
      part_valid  <= valid_in;
      block_valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      part_status  <= status_in;
      part_initial <= block_t'(initial_block);
      block_status <= part_status;
      block_data   <= merged;
    end
  end

  // third cycle, output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out <= '0;
    end else if (advance) begin
      out.valid <= block_valid;
      out.md <= (block_valid && (block_status.exc != EXC_NO_ROOT)) ? MD_W'(block_data) : '0;
      out.status <= block_valid ? block_status : '0;
    end
  end

endmodule
