module rpe_pass_handover_checker
  import rpe_pkg::*;
#(
    parameter int WAIT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic handover_0,
    input logic handover_1,

    /* verilator lint_off UNUSEDSIGNAL */
    // slots come whole, and without a wait only some of their fields are checked
    input logic  advance,
    input slot_t taken,
    input slot_t held,
    input slot_t slot_1,
    input slot_t built,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [    DEEP_W-1:0] deep_data,
    input logic [DEEP_LEN_W-1:0] deep_count,
    input logic                  deep_ended,
    input logic                  deep_trunc
);

  // one second-pass lane serves both head lanes
  a_one_handover :
  assert property (@(posedge clk) disable iff (!rst_n) !(handover_0 && handover_1));

  // a walk is handed over only from a full head window, at a cursor inside it or at its end
  a_handover_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken.valid |-> (taken.full && !taken.gap && (taken.exc == EXC_NONE) && !taken.running &&
      (int'(taken.cursor) <= WINDOW_BYTES) && (int'(taken.resume_stage) < STAGES)));

  // wait delay
  if (WAIT > 0) begin : g_wait
    logic  [WAIT:1] shadow_valid;
    slot_t [WAIT:1] shadow;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_valid <= '0;
      end else if (advance) begin
        shadow_valid[1] <= taken.valid;
        for (int k = 2; k <= WAIT; k++) begin
          shadow_valid[k] <= shadow_valid[k-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        shadow[1] <= taken;
        for (int k = 2; k <= WAIT; k++) begin
          shadow[k] <= shadow[k-1];
        end
      end
    end

    a_wait_valid :
    assert property (@(posedge clk) disable iff (!rst_n) held.valid == shadow_valid[WAIT]);

    a_wait_slot :
    assert property (@(posedge clk) disable iff (!rst_n) held.valid |-> (held == shadow[WAIT]));
  end

  // every deep byte is in when the entry is read
  a_deep_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_1.valid |-> (deep_ended || deep_trunc || (int'(deep_count) == DEEP_BYTES)));

  // second window byte by byte from the packet's bytes
  logic [WINDOW_BYTES-1:0][7:0] expected_window;
  int                           expected_len;

  always_comb begin
    int position;
    expected_len = 0;
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      position = int'(slot_1.cursor) + i;
      expected_window[i] = 8'h00;
      if (position < int'(slot_1.win_len)) begin
        expected_window[i] = slot_1.window[8*position+:8];
        expected_len = expected_len + 1;
      end else if ((position >= WINDOW_BYTES) && (position - WINDOW_BYTES < int'(deep_count))) begin
        expected_window[i] = deep_data[8*(position-WINDOW_BYTES)+:8];
        expected_len = expected_len + 1;
      end
    end
  end

  a_second_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_1.valid |-> (built.window == expected_window));

  a_second_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_1.valid |-> (int'(built.win_len) == expected_len));

  a_second_extent :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_1.valid |-> !(built.whole && built.full));

  // the handover from the second head lane, at the window end, of a cut packet and of a
  // packet that ends inside the second window
  c_lane_1 :
  cover property (@(posedge clk) disable iff (!rst_n) handover_1);

  c_window_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken.valid && (int'(taken.cursor) == WINDOW_BYTES));

  c_deep_cut :
  cover property (@(posedge clk) disable iff (!rst_n) slot_1.valid && deep_trunc);

  c_second_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot_1.valid && deep_ended && (expected_len < WINDOW_BYTES));

endmodule

bind rpe_pass_handover rpe_pass_handover_checker #(
    .WAIT(WAIT)
) u_pass_handover_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .advance   (advance),
    .handover_0(handover_0),
    .handover_1(handover_1),
    .taken     (taken),
    .held      (held),
    .slot_1    (slot_1),
    .deep_data (deep.data),
    .deep_count(deep.count),
    .deep_ended(deep.ended),
    .deep_trunc(deep.trunc),
    .built     (built)
);
