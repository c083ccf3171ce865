module rpe_md_assemble
  import rpe_pkg::*;
#(
    parameter int GROUPS = STAGES,
    parameter int GROUP_RECORDS = RULES,
    parameter int PARTS = 4,
    parameter int AREA_W = $clog2(MD_FRAMES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic    valid_in,
    input status_t status_in,

    // records in walk order, group k holds the rules of the node at stage k
    input logic [GROUPS*GROUP_RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] area_data,
    input logic [GROUPS*GROUP_RECORDS-1:0][MD_AREA_BYTES-1:0]      area_enable,
    input logic [GROUPS*GROUP_RECORDS-1:0][       AREA_W-1:0]      area_select,

    output lane_out_t out
);

  localparam int RECORDS = GROUPS * GROUP_RECORDS;
  localparam int PART_RECORDS = (RECORDS + PARTS - 1) / PARTS;
  localparam int TREE_LEVELS = $clog2(PART_RECORDS);
  localparam int TREE_LEAVES = 1 << TREE_LEVELS;
  localparam int AREAS = MD_BYTES / MD_AREA_BYTES;

  typedef logic [MD_BYTES-1:0][7:0] block_t;
  typedef logic [MD_BYTES-1:0] mask_t;

  // first cycle, merge within each part
  block_t  [PARTS-1:0] part_data;
  mask_t   [PARTS-1:0] part_enable;
  logic                part_valid;
  status_t             part_status;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    block_t [TREE_LEVELS:0][TREE_LEAVES-1:0] tree_data;
    mask_t  [TREE_LEVELS:0][TREE_LEAVES-1:0] tree_enable;

    // a later record wins, so the right-hand side of every merge takes precedence
    always_comb begin
      for (int i = 0; i < TREE_LEAVES; i++) begin
        tree_data[0][i]   = '0;
        tree_enable[0][i] = '0;
        if ((i < PART_RECORDS) && (p * PART_RECORDS + i < RECORDS)) begin
          for (int a = 0; a < AREAS; a++) begin
            for (int j = 0; j < MD_AREA_BYTES; j++) begin
              tree_data[0][i][a*MD_AREA_BYTES+j] = area_data[p*PART_RECORDS+i][j];
              tree_enable[0][i][a*MD_AREA_BYTES+j] = area_enable[p*PART_RECORDS+i][j] &&
                  (area_select[p*PART_RECORDS+i] == AREA_W'(a));
            end
          end
        end
      end
      for (int level = 1; level <= TREE_LEVELS; level++) begin
        for (int node = 0; node < TREE_LEAVES; node++) begin
          tree_data[level][node]   = '0;
          tree_enable[level][node] = '0;
          if (node < (TREE_LEAVES >> level)) begin
            for (int b = 0; b < MD_BYTES; b++) begin
              tree_enable[level][node][b] = tree_enable[level-1][2*node][b] ||
                  tree_enable[level-1][2*node+1][b];
              tree_data[level][node][b] = tree_enable[level-1][2*node+1][b] ?
                  tree_data[level-1][2*node+1][b] : tree_data[level-1][2*node][b];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        part_enable[p] <= '0;
      end else if (advance) begin
        part_enable[p] <= tree_enable[TREE_LEVELS][0];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        part_data[p] <= tree_data[TREE_LEVELS][0];
      end
    end
  end

  // second cycle, merge the parts over a zeroed block
  block_t  merged;
  block_t  block_data;
  logic    block_valid;
  status_t block_status;

  always_comb begin
    merged = '0;
    for (int p = 0; p < PARTS; p++) begin
      for (int b = 0; b < MD_BYTES; b++) begin
        if (part_enable[p][b]) begin
          merged[b] = part_data[p][b];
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
