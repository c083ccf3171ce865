module rpe_md_merge
  import rpe_pkg::*;
#(
    parameter int LEAVES = RULES,
    parameter int MARKS  = 1,
    parameter int AREA_W = $clog2(MD_FRAMES + 1)
) (
    // records in merge order, a later leaf wins
    input logic [LEAVES-1:0][MD_AREA_BYTES-1:0][7:0] area_data,
    input logic [LEAVES-1:0][MD_AREA_BYTES-1:0]      area_enable,
    input logic [LEAVES-1:0][       AREA_W-1:0]      area_select,
    input logic [LEAVES-1:0]                         leaf_keep,
    input logic [LEAVES-1:0][        MARKS-1:0]      leaf_mark,

    // bytes written by the leaves of each mark
    output logic [MD_BYTES-1:0][         7:0] data,
    output logic [   MARKS-1:0][MD_BYTES-1:0] marked
);

  localparam int LEVELS = $clog2(LEAVES);
  localparam int WIDTH = 1 << LEVELS;
  localparam int AREAS = MD_BYTES / MD_AREA_BYTES;

  typedef logic [MD_BYTES-1:0][7:0] block_t;
  typedef logic [MD_BYTES-1:0] mask_t;

  block_t [LEVELS:0][WIDTH-1:0]            tree_data;
  mask_t  [LEVELS:0][WIDTH-1:0]            tree_enable;
  mask_t  [LEVELS:0][WIDTH-1:0][MARKS-1:0] tree_marked;

  // the right-hand side of every merge takes precedence, and marks only gather
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      tree_data[0][i]   = '0;
      tree_enable[0][i] = '0;
      tree_marked[0][i] = '0;
      if (i < LEAVES) begin
        for (int a = 0; a < AREAS; a++) begin
          for (int j = 0; j < MD_AREA_BYTES; j++) begin
            tree_data[0][i][a*MD_AREA_BYTES+j] = area_data[i][j];
            tree_enable[0][i][a*MD_AREA_BYTES+j] = area_enable[i][j] && leaf_keep[i] &&
                (area_select[i] == AREA_W'(a));
          end
        end
        for (int m = 0; m < MARKS; m++) begin
          tree_marked[0][i][m] = leaf_mark[i][m] ? tree_enable[0][i] : '0;
        end
      end
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < WIDTH; node++) begin
        tree_data[level][node]   = '0;
        tree_enable[level][node] = '0;
        tree_marked[level][node] = '0;
        if (node < (WIDTH >> level)) begin
          tree_enable[level][node] = tree_enable[level-1][2*node] | tree_enable[level-1][2*node+1];
          for (int m = 0; m < MARKS; m++) begin
            tree_marked[level][node][m] = tree_marked[level-1][2*node][m] |
                tree_marked[level-1][2*node+1][m];
          end
          for (int b = 0; b < MD_BYTES; b++) begin
            tree_data[level][node][b] = tree_enable[level-1][2*node+1][b] ?
                tree_data[level-1][2*node+1][b] : tree_data[level-1][2*node][b];
          end
        end
      end
    end
  end

  assign data = tree_data[LEVELS][0];

  for (genvar m = 0; m < MARKS; m++) begin : g_mark
    assign marked[m] = tree_marked[LEVELS][0][m];
  end

endmodule
