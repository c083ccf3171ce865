module rpe_window_shift
  import rpe_pkg::*;
(
    input logic clk,
    input logic advance,

    // first cycle
    input logic [WINDOW_W-1:0] window,
    input logic [CURSOR_W-1:0] cursor,

    // second cycle
    input  logic [  DEEP_W-1:0] deep,
    output logic [WINDOW_W-1:0] shifted
);

  localparam logic [CURSOR_W-1:0] DEEP_START = CURSOR_W'(WINDOW_BYTES);

  if (DEEP_W != WINDOW_W) begin : g_width_check
    $error("rpe_window_shift: deep bytes and window must be the same width");
  end

  // head bytes move down while the deep entry is read
  logic [WINDOW_W-1:0] head_part;
  logic [CURSOR_W-1:0] deep_shift;

  always_ff @(posedge clk) begin
    if (advance) begin
      head_part  <= window >> {cursor, 3'b000};
      deep_shift <= DEEP_START - cursor;
    end
  end

  // deep bytes move up behind them. Head and deep capture both write zeros past the packet's end,
  // so an OR joins the two parts and no byte mask is needed here
  assign shifted = head_part | (deep << {deep_shift, 3'b000});

endmodule
