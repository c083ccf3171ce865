`timescale 1ns / 1ps
module tb_xmatch_reset;

  // Port widths of the routed unit are written out for the small configuration instead of taken
  // from rpe_pkg, because Icarus cannot elaborate the package functions.
  localparam int LANES = 3;
  localparam int ENTRY_IDX_W = 2;
  localparam int NODE_W = 6;
  localparam int KEY_W = 32;
  localparam int IMAGE_BITS = 395;
  localparam int DESC_BITS = 319;
  localparam int TAG_BITS = 5;
  localparam int STORE_BITS = TAG_BITS + IMAGE_BITS;
  localparam int LANE_REQ_BITS = 2 + NODE_W + KEY_W + ENTRY_IDX_W;
  localparam int LANE_RSP_BITS = 2 + 2 * ENTRY_IDX_W + DESC_BITS + 1;
  localparam int REQ_BITS = LANES * LANE_REQ_BITS;
  localparam int RSP_BITS = LANES * LANE_RSP_BITS;

  // response fields from the top bit down: hit, index, parity_err, parity_index, action,
  // action_parity_err, the last two at the bottom of each lane
  localparam int RSP_HIT = LANE_RSP_BITS - 1;
  localparam int RSP_PARITY = RSP_HIT - 1 - ENTRY_IDX_W;

  localparam int CYCLES = 500;
  localparam int SEED = 5;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   wr_en;
  logic [ENTRY_IDX_W-1:0] wr_index;
  logic [ STORE_BITS-1:0] wr_store;
  logic [ENTRY_IDX_W-1:0] rd_index;
  logic [ STORE_BITS-1:0] rd_store;
  logic [   REQ_BITS-1:0] req;
  logic [   RSP_BITS-1:0] rsp;

  int                     errors = 0;
  int                     unknown_at_start = 0;
  int                     seed = SEED;

  always #5 clk = !clk;

  rpe_xmatch u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_index(wr_index),
      .wr_store(wr_store),
      .rd_index(rd_index),
      .rd_store(rd_store),
      .req     (req),
      .rsp     (rsp)
  );

  function automatic int count_unknown(input logic [STORE_BITS+RSP_BITS-1:0] value);
    int count = 0;
    for (int b = 0; b < $bits(value); b++) begin
      if (value[b] !== 1'b0 && value[b] !== 1'b1) count++;
    end
    return count;
  endfunction

  task automatic drive_random();
    wr_en    = ($random(seed) % 3) == 0;
    wr_index = ENTRY_IDX_W'($random(seed));
    for (int b = 0; b < STORE_BITS; b++) begin
      wr_store[b] = $random(seed);
    end
    rd_index = ENTRY_IDX_W'($random(seed));
    for (int b = 0; b < REQ_BITS; b++) begin
      req[b] = $random(seed);
    end
  endtask

  initial begin
    wr_en    = 1'b0;
    wr_index = '0;
    wr_store = '0;
    rd_index = '0;
    req      = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      req[(lane+1)*LANE_REQ_BITS-1] = 1'b1;
    end

    // every register starts unknown
    #1;
    unknown_at_start = count_unknown({rd_store, rsp});
    $display("%0d output bits unknown before reset", unknown_at_start);
    if (unknown_at_start == 0) begin
      $display("error: outputs known before reset, the start state is not unknown");
      errors++;
    end

    // a reset table holds no member, so nothing hits and nothing reports parity
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (count_unknown({rd_store, rsp}) != 0) begin
      $display("error: %0d output bits unknown after reset", count_unknown({rd_store, rsp}));
      errors++;
    end
    if (rd_store !== '0) begin
      $display("error: read port not clear after reset");
      errors++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (rsp[lane*LANE_RSP_BITS+RSP_HIT] !== 1'b0 || rsp[lane*LANE_RSP_BITS+RSP_PARITY] !== 1'b0 ||
          rsp[lane*LANE_RSP_BITS+:DESC_BITS+1] !== '0) begin
        $display("error: lane %0d responds after reset", lane);
        errors++;
      end
    end

    // known inputs keep every output known
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive_random();
      #1;
      if (count_unknown({rd_store, rsp}) != 0) begin
        if (errors < 10) $display("error: unknown output bits in cycle %0d", cycle);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST gate_xmatch_reset PASS");
    end else begin
      $display("TEST gate_xmatch_reset FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
