module rpe_hdr_view
  import rpe_pkg::*;
#(
    parameter int SPAN = VIEW_BYTES
) (
    input  logic [   WINDOW_W-1:0] window,
    input  logic [   CURSOR_W-1:0] cursor,
    output logic [SPAN-1:0][7:0] view
);

  localparam int EXTENDED_W = WINDOW_W + SPAN * 8;

  logic [EXTENDED_W-1:0] extended;

  // bytes at or past the window end read as zero
  assign extended = {{(SPAN * 8) {1'b0}}, window};
  assign view     = (SPAN * 8)'(extended >> {cursor, 3'b000});

endmodule
