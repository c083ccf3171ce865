module rpe_md_extract
  import rpe_pkg::*;
#(
    parameter int RECORDS = STAGES * RULES,
    parameter int AREA_W  = $clog2(MD_FRAMES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic    [WINDOW_W-1:0] window,
    input record_t [ RECORDS-1:0] records,

    output logic [RECORDS-1:0][MD_AREA_BYTES-1:0][7:0] area_data,
    output logic [RECORDS-1:0][MD_AREA_BYTES-1:0]      area_enable,
    output logic [RECORDS-1:0][       AREA_W-1:0]      area_select
);

  localparam int CHUNK_BYTES = 1 << MD_LEN_W;
  localparam int CHUNK_W = $clog2(CHUNK_BYTES);
  localparam int BLOCKS = WINDOW_BYTES / CHUNK_BYTES;
  localparam int WIN_OFF_W = $clog2(WINDOW_BYTES);
  localparam int BLOCK_W = WIN_OFF_W - CHUNK_W;

  typedef logic [CHUNK_BYTES-1:0][7:0] chunk_t;
  typedef logic [2*CHUNK_BYTES-1:0][7:0] pair_t;

  // coarse step
  chunk_t [   BLOCKS:0]               blocks;

  logic   [RECORDS-1:0]               coarse_valid;
  pair_t  [RECORDS-1:0]               coarse_data;
  logic   [RECORDS-1:0][ CHUNK_W-1:0] coarse_shift;
  logic   [RECORDS-1:0][MD_OFF_W-1:0] coarse_off;
  logic   [RECORDS-1:0][MD_LEN_W-1:0] coarse_len;
  logic   [RECORDS-1:0][  AREA_W-1:0] coarse_area;

  assign blocks = {chunk_t'('0), window};

  // the window is selected in two 16:1 steps, a 16-byte block pair and then the byte within it,
  // instead of one 256:1 mux per byte
  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    logic                dest_ok;
    logic                outside;
    logic  [BLOCK_W-1:0] block;
    pair_t               pair;

    assign dest_ok = !records[r].frame || (records[r].depth < DEPTH_W'(MD_FRAMES));
    assign outside = records[r].source[MD_IMM_W-1:WIN_OFF_W] != '0;
    assign block   = records[r].source[WIN_OFF_W-1:CHUNK_W];

    always_comb begin
      pair = '0;
      if (records[r].immediate) begin
        pair[1:0] = records[r].source;
      end else if (!outside) begin
        pair[CHUNK_BYTES-1:0] = blocks[block];
        pair[2*CHUNK_BYTES-1:CHUNK_BYTES] = blocks[block+1];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        coarse_valid[r] <= 1'b0;
      end else if (advance) begin
        coarse_valid[r] <= records[r].valid && dest_ok;
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        coarse_data[r]  <= pair;
        coarse_shift[r] <= records[r].immediate ? '0 : records[r].source[CHUNK_W-1:0];
        coarse_off[r]   <= records[r].md_off;
        coarse_len[r]   <= records[r].len_m1;
        coarse_area[r]  <= records[r].frame ? AREA_W'(records[r].depth) + AREA_W'(1) : '0;
      end
    end

    // byte within the pair
    chunk_t aligned;

    always_comb begin
      for (int b = 0; b < CHUNK_BYTES; b++) begin
        aligned[b] = coarse_data[r][(CHUNK_W+1)'(b)+(CHUNK_W+1)'(coarse_shift[r])];
      end
    end

    // placement in the area, clipped at its end
    logic [MD_AREA_BYTES-1:0][7:0] placed;
    logic [MD_AREA_BYTES-1:0]      placed_enable;

    always_comb begin
      for (int j = 0; j < MD_AREA_BYTES; j++) begin
        logic [MD_OFF_W-1:0] distance;
        distance = MD_OFF_W'(j) - coarse_off[r];
        placed[j] = aligned[distance[CHUNK_W-1:0]];
        placed_enable[j] = coarse_valid[r] && (MD_OFF_W'(j) >= coarse_off[r]) &&
            (distance <= MD_OFF_W'(coarse_len[r]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        area_enable[r] <= '0;
      end else if (advance) begin
        area_enable[r] <= placed_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        area_data[r]   <= placed;
        area_select[r] <= coarse_area[r];
      end
    end
  end

endmodule
