module rpe_len_fn
  import rpe_pkg::*;
#(
    parameter int SPAN = VIEW_BYTES,
    parameter int FIELD_W = 9,
    parameter int PRODUCT_W = FIELD_W + 4
) (
    input  logic [SPAN-1:0][          7:0] view,
    input  logic [     5:0]                len_off,
    input  logic [     2:0]                len_bytes,
    input  logic [    31:0]                len_mask,
    input  logic [     4:0]                mask_shift,
    input  logic                           len_swap,
    input  logic                           enable,
    input  logic [     3:0]                len_mult,
    output logic [     3:0][PRODUCT_W-1:0] partial,
    output logic                           saturate
);

  logic [        2:0]      bytes_used;
  logic [        3:0][7:0] loaded;
  logic [       31:0]      masked;
  logic [       31:0]      shifted;
  logic [       31:0]      swapped;
  logic [FIELD_W-1:0]      field;
  logic [        3:0]      multiplier;

  assign bytes_used = (len_bytes == 3'd0) ? 3'd1 : (len_bytes > 3'd4) ? 3'd4 : len_bytes;

  // little-endian load of the used bytes
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      loaded[i] = (3'(i) < bytes_used) ? view[int'(len_off)+i] : 8'h00;
    end
  end

  assign masked  = loaded & len_mask;
  assign shifted = masked >> mask_shift;

  // reverse the used bytes
  always_comb begin
    swapped = shifted;
    if (len_swap) begin
      unique case (bytes_used)
        3'd1: swapped = {24'h0, shifted[7:0]};
        3'd2: swapped = {16'h0, shifted[7:0], shifted[15:8]};
        3'd3: swapped = {8'h0, shifted[7:0], shifted[15:8], shifted[23:16]};
        default: swapped = {shifted[7:0], shifted[15:8], shifted[23:16], shifted[31:24]};
      endcase
    end
  end

  // a field value past FIELD_W bits gives a length beyond the window, so only a flag is kept
  // and the bound check fails it the same way
  assign multiplier = enable ? len_mult : 4'h0;
  assign field      = swapped[FIELD_W-1:0];
  assign saturate   = (|swapped[31:FIELD_W]) && (|multiplier);

  // partial products, summed in the next cycle
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      partial[k] = multiplier[k] ? (PRODUCT_W'(field) << k) : '0;
    end
  end

endmodule
