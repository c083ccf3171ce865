module rpe_pass_handover
  import rpe_pkg::*;
#(
    parameter int HOLD_WAIT = DEFAULT_HOLD_WAIT
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // slots past the last stage of the head lanes
    input slot_t lane_0_slot,
    input slot_t lane_1_slot,

    rpe_deep_if.handover deep,

    // entry slot of the second-pass lane
    output slot_t resume,
    output logic  busy
);

  localparam int WAIT = pass_wait(HOLD_WAIT);
  localparam int IPV6_ADDR_OFF = 8;
  localparam int IPV4_ADDR_OFF = 12;
  localparam int ADDR_BYTES = 32;
  localparam int ADDR_WORDS = ADDR_BYTES / 2;
  localparam int IPV4_FIRST_WORD = (IPV4_ADDR_OFF - IPV6_ADDR_OFF) / 2;
  localparam int IPV4_WORDS = 4;
  localparam int IP_SPAN = IPV6_ADDR_OFF + ADDR_BYTES;

  // handed-over slot, at most one of the two lanes in a cycle
  logic  handover_0;
  logic  handover_1;
  slot_t taken;

  assign handover_0 = lane_0_slot.valid && lane_0_slot.resumed;
  assign handover_1 = lane_1_slot.valid && lane_1_slot.resumed;

  always_comb begin
    taken       = handover_1 ? lane_1_slot : lane_0_slot;
    taken.valid = handover_0 || handover_1;
  end

  // wait for the deep bytes
  slot_t held;
  logic  wait_busy;

  if (WAIT == 0) begin : g_no_wait
    assign held      = taken;
    assign wait_busy = 1'b0;
  end else if (WAIT == 1) begin : g_one_wait
    // a RAM would read the entry being written
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held <= slot_empty(held);
      end else if (advance) begin
        held <= taken;
      end
    end

    assign wait_busy = held.valid;
  end else begin : g_wait
    localparam int DEPTH = 1 << $clog2(WAIT);
    localparam int ADDR_W = $clog2(DEPTH);

    // the read trails the write by WAIT - 1 entries and the registered read adds one
    localparam logic [ADDR_W-1:0] READ_START = ADDR_W'(DEPTH - (WAIT - 1));

    logic  [ADDR_W-1:0] wr_ptr;
    logic  [ADDR_W-1:0] rd_ptr;
    logic  [ DEPTH-1:0] wait_valid;
    logic               held_valid;
    slot_t              held_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr     <= '0;
        rd_ptr     <= READ_START;
        wait_valid <= '0;
        held_valid <= 1'b0;
      end else if (advance) begin
        wr_ptr             <= wr_ptr + 1'b1;
        rd_ptr             <= rd_ptr + 1'b1;
        wait_valid[wr_ptr] <= taken.valid;
        held_valid         <= wait_valid[rd_ptr];
      end
    end

    rpe_ram_1r1w #(
        .WIDTH($bits(slot_t)),
        .DEPTH(DEPTH)
    ) u_wait_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (advance && taken.valid),
        .wr_addr(wr_ptr),
        .wr_data(taken),
        .rd_en  (advance),
        .rd_addr(rd_ptr),
        .rd_data(held_data)
    );

    always_comb begin
      held       = held_data;
      held.valid = held_valid;
    end

    assign wait_busy = held_valid || (|wait_valid);
  end

  // shift cycle 1: deep read, head bytes shifted, address words gathered
  assign deep.read  = held.valid;
  assign deep.index = held.deep_index;

  logic [IP_SPAN-1:0][7:0] ip_view;
  logic [ADDR_WORDS-1:0][CSUM_W-1:0] addr_words;
  logic [1:0][CSUM_W-1:0] addr_pair;

  rpe_hdr_view #(
      .SPAN(IP_SPAN)
  ) u_ip_view (
      .window(held.window),
      .cursor(held.csum.ip.cursor),
      .view  (ip_view)
  );

  // words are paired from the first address byte, so the sum is in the header's own alignment
  always_comb begin
    for (int w = 0; w < ADDR_WORDS; w++) begin
      addr_words[w] = {ip_view[IPV6_ADDR_OFF+2*w], ip_view[IPV6_ADDR_OFF+2*w+1]};
      if (!held.csum.ip.valid) begin
        addr_words[w] = '0;
      end else if (!held.csum.ip.ipv6 &&
                   ((w < IPV4_FIRST_WORD) || (w >= IPV4_FIRST_WORD + IPV4_WORDS))) begin
        addr_words[w] = '0;
      end
    end
  end

  rpe_csum_compress #(
      .INPUTS (ADDR_WORDS),
      .OUTPUTS(2)
  ) u_addr_compress (
      .in_words (addr_words),
      .out_words(addr_pair)
  );

  slot_t                             slot_1;
  logic  [          1:0][CSUM_W-1:0] addr_pair_1;
  logic  [WIN_LEN_W-1:0]             head_left_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_1 <= slot_empty(slot_1);
    end else if (advance) begin
      slot_1 <= held;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      addr_pair_1 <= addr_pair;
      head_left_1 <= (held.win_len > held.cursor) ? held.win_len - held.cursor : '0;
    end
  end

  // shift cycle 2: second window and its extent
  logic [WINDOW_W-1:0] window_2;

  rpe_window_shift u_shift (
      .clk    (clk),
      .advance(advance),
      .window (held.window),
      .cursor (held.cursor),
      .deep   (deep.data),
      .shifted(window_2)
  );

  logic [  CSUM_W:0] addr_total;
  logic [CSUM_W-1:0] addr_own;
  logic [CSUM_W-1:0] addr_sum;

  assign addr_total = {1'b0, addr_pair_1[0]} + {1'b0, addr_pair_1[1]};
  assign addr_own   = addr_total[CSUM_W-1:0] + CSUM_W'(addr_total[CSUM_W]);

  // the lane tail takes the sum in packet alignment, as it sums addresses it finds in its window
  assign addr_sum   = slot_1.csum.ip.cursor[0] ? {addr_own[7:0], addr_own[CSUM_W-1:8]} : addr_own;

  // deep bytes inside the second window, and whether the packet's end is known
  logic  [WIN_LEN_W-1:0] deep_in;
  logic                  end_known;
  logic                  block_trunc;
  slot_t                 built;

  assign deep_in     = (WIN_LEN_W'(deep.count) < slot_1.cursor) ? WIN_LEN_W'(deep.count) :
      slot_1.cursor;
  assign end_known = deep.ended || deep.trunc;
  assign block_trunc = slot_1.trunc || deep.trunc;

  always_comb begin
    built         = slot_1;
    built.window  = window_2;
    built.win_len = head_left_1 + deep_in;
    built.whole   = end_known && !block_trunc && (WIN_LEN_W'(deep.count) <= slot_1.cursor);
    built.full    = !end_known || (WIN_LEN_W'(deep.count) > slot_1.cursor);
    built.trunc   = block_trunc;
    built.base    = slot_1.cursor;
    built.cursor  = '0;
    built.running = 1'b1;

    // the partial result already holds the first pass's records
    for (int k = 0; k < STAGES; k++) begin
      for (int r = 0; r < RULES; r++) begin
        built.records[k][r].valid = 1'b0;
      end
    end

    // the current ip layer lies before the second window, so its addresses go as a sum
    built.csum.ip.before_base = slot_1.csum.ip.valid;
    built.csum.ip.addr_sum    = addr_sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume <= slot_empty(resume);
    end else if (advance) begin
      resume <= slot_1.valid ? built : slot_empty(built);
    end
  end

  assign busy = wait_busy || slot_1.valid || resume.valid;

endmodule
