module rpe_toeplitz
  import rpe_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     advance,     // registers hold when low
    input  logic                     prof_valid,  // cycle t
    input  hash_prof_t               prof,        // cycle t
    input  logic       [DEPTH_W-1:0] depth,       // cycle t, frame of the current-frame area
    input  logic       [   MD_W-1:0] md,          // cycle t+1, the block of that packet
    output logic                     hash_valid,  // cycle t+2
    output logic       [ HASH_W-1:0] hash         // cycle t+2, zero when not valid
);

  localparam int SECRET_W = HASH_KEY_BYTES * 8;
  localparam int FIELD_W = HASH_FIELD_BYTES * 8;
  localparam int SLICE_W = HASH_W + FIELD_W - 1;
  localparam int INPUT_OFF_W = $clog2(HASH_FIELDS * HASH_FIELD_BYTES + 1);
  localparam int AREA_IDX_W = $clog2(MD_FRAMES + 2);
  localparam int AREA_W = MD_AREA_BYTES * 8;
  localparam int AREAS = MD_FRAMES + 1;

  // area, input offset and key slice of each field
  logic [HASH_FIELDS-1:0][      AREA_IDX_W-1:0] area_index;
  logic [HASH_FIELDS-1:0][     INPUT_OFF_W-1:0] input_offset;
  logic [HASH_FIELDS-1:0][HASH_FIELD_BYTES-1:0] byte_enable;
  logic [HASH_FIELDS-1:0][         SLICE_W-1:0] key_slice;

  always_comb begin
    logic [INPUT_OFF_W-1:0] running;
    logic [   SECRET_W-1:0] shifted;
    running = '0;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      if (prof.field[f].area == AREA_CURRENT) begin
        area_index[f] = AREA_IDX_W'(depth) + AREA_IDX_W'(1);
      end else begin
        area_index[f] = AREA_IDX_W'(prof.field[f].area);
      end

      for (int b = 0; b < HASH_FIELD_BYTES; b++) begin
        byte_enable[f][b] = prof.field[f].enable && (b <= int'(prof.field[f].len_m1));
      end

      input_offset[f] = running;
      if (prof.field[f].enable) begin
        running = running + INPUT_OFF_W'(prof.field[f].len_m1) + INPUT_OFF_W'(1);
      end

      // key bit j is prof.key bit SECRET_W-1-j, so the slice starts at the top after the shift
      shifted = prof.key << (8 * int'(input_offset[f]));
      for (int m = 0; m < SLICE_W; m++) begin
        key_slice[f][m] = shifted[SECRET_W-1-m];
      end
    end
  end

  logic                                         field_valid;
  logic [HASH_FIELDS-1:0][      AREA_IDX_W-1:0] field_area;
  logic [HASH_FIELDS-1:0][        MD_OFF_W-1:0] field_offset;
  logic [HASH_FIELDS-1:0][HASH_FIELD_BYTES-1:0] field_enable;
  logic [HASH_FIELDS-1:0][         SLICE_W-1:0] field_slice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field_valid <= 1'b0;
    end else if (advance) begin
      field_valid <= prof_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int f = 0; f < HASH_FIELDS; f++) begin
        field_area[f]   <= area_index[f];
        field_offset[f] <= prof.field[f].offset;
        field_enable[f] <= byte_enable[f];
        field_slice[f]  <= key_slice[f];
      end
    end
  end

  // field bytes from the assembled block
  logic [HASH_FIELDS-1:0][HASH_FIELD_BYTES-1:0][7:0] field_bytes;

  always_comb begin
    logic [AREA_W-1:0] area_data;
    logic [AREA_W-1:0] aligned;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      area_data = '0;
      for (int a = 0; a < AREAS; a++) begin
        if (int'(field_area[f]) == a) begin
          area_data = md[a*AREA_W+:AREA_W];
        end
      end
      aligned = area_data >> (8 * int'(field_offset[f]));
      for (int b = 0; b < HASH_FIELD_BYTES; b++) begin
        field_bytes[f][b] = field_enable[f][b] ? aligned[8*b+:8] : 8'h00;
      end
    end
  end

  // toeplitz product of each field with its slice
  logic [HASH_FIELDS-1:0][FIELD_W-1:0] field_input;
  logic [HASH_FIELDS-1:0][ HASH_W-1:0] contribution;
  logic [     HASH_W-1:0]              product;

  always_comb begin
    for (int f = 0; f < HASH_FIELDS; f++) begin
      for (int j = 0; j < FIELD_W; j++) begin
        field_input[f][j] = field_bytes[f][j/8][7-(j%8)];
      end
    end
  end

  for (genvar f = 0; f < HASH_FIELDS; f++) begin : g_field
    for (genvar n = 0; n < HASH_W; n++) begin : g_bit
      assign contribution[f][HASH_W-1-n] = ^(field_input[f] & field_slice[f][n+:FIELD_W]);
    end
  end

  always_comb begin
    product = '0;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      product = product ^ contribution[f];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_valid <= 1'b0;
      hash       <= '0;
    end else if (advance) begin
      hash_valid <= field_valid;
      hash       <= field_valid ? product : '0;
    end
  end

endmodule
