module tb_xmatch;
  import rpe_pkg::*;

  // match image as the interface document gives it
  localparam int IMAGE_BITS = 395;
  localparam int NODE_VALUE_LSB = 389;
  localparam int NODE_MASK_LSB = 383;
  localparam int KEY_VALUE_LSB = 351;
  localparam int KEY_MASK_LSB = 319;
  localparam int DESC_BITS = 319;
  localparam int TB_ENTRIES = ENTRIES;
  // a head lane per segment, then a second-pass lane per pair of segments
  localparam int HEAD_LANES = SEGMENTS;
  localparam int LANES = HEAD_LANES + HEAD_LANES / 2;
  localparam int PHASE_CYCLES = 1000;
  localparam int SEED = 11;
  localparam int CYCLES = 20000;

  typedef struct {
    logic [IMAGE_BITS-1:0] image;
    logic [1:0]            member;
    logic [1:0]            member_check;
    logic                  parity;
  } ref_entry_t;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;

  logic                           wr_en;
  logic         [ENTRY_IDX_W-1:0] wr_index;
  match_store_t                   wr_store;
  logic         [ENTRY_IDX_W-1:0] rd_index;
  match_store_t                   rd_store;
  match_req_t   [      LANES-1:0] req;
  match_rsp_t   [      LANES-1:0] rsp;

  ref_entry_t                     model             [TB_ENTRIES];
  logic         [            5:0] node_pool         [         4];
  logic         [           31:0] key_pool          [         6];

  int                             errors = 0;
  int                             checks = 0;
  int                             hits = 0;
  int                             parity_errors = 0;
  int                             clean_lookups = 0;
  int                             copy_errors = 0;
  int                             fresh_reads = 0;
  int                             pass_hits = 0;
  int                             idle_pass_cycles = 0;
  string                          first_error = "";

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

  function automatic void fail(input string message);
    if (errors == 0) first_error = message;
    if (errors < 10) $display("error: %s", message);
    errors++;
  endfunction

  // reference, bit positions and rules from the interface document
  function automatic logic image_parity(input logic [IMAGE_BITS-1:0] image);
    int ones = 0;
    for (int b = 0; b < IMAGE_BITS; b++) begin
      if (image[b]) ones++;
    end
    return 1'(ones % 2);
  endfunction

  function automatic logic entry_bad(input ref_entry_t entry);
    return (image_parity(entry.image) != entry.parity) || (entry.member != entry.member_check);
  endfunction

  function automatic logic entry_matches(input ref_entry_t entry, input logic epoch,
                                         input logic [5:0] node, input logic [31:0] key);
    logic [ 5:0] node_value = entry.image[NODE_VALUE_LSB+:6];
    logic [ 5:0] node_mask = entry.image[NODE_MASK_LSB+:6];
    logic [31:0] key_value = entry.image[KEY_VALUE_LSB+:32];
    logic [31:0] key_mask = entry.image[KEY_MASK_LSB+:32];
    return entry.member[epoch] && (((node ^ node_value) & node_mask) == 0) &&
        (((key ^ key_value) & key_mask) == 0);
  endfunction

  // random entry, sometimes with inverted parity or a mismatched membership copy
  function automatic ref_entry_t random_entry();
    ref_entry_t entry;
    for (int w = 0; w < IMAGE_BITS / 32; w++) begin
      entry.image[w*32+:32] = $urandom;
    end
    entry.image[NODE_VALUE_LSB+:6] = node_pool[$urandom%4];
    case ($urandom % 3)
      0: entry.image[NODE_MASK_LSB+:6] = 6'h3f;
      1: entry.image[NODE_MASK_LSB+:6] = 6'h00;
      default: entry.image[NODE_MASK_LSB+:6] = 6'($urandom);
    endcase
    entry.image[KEY_VALUE_LSB+:32] = key_pool[$urandom%6];
    case ($urandom % 4)
      0: entry.image[KEY_MASK_LSB+:32] = 32'hffff_ffff;
      1: entry.image[KEY_MASK_LSB+:32] = 32'h0000_ffff;
      2: entry.image[KEY_MASK_LSB+:32] = 32'h0000_0000;
      default: entry.image[KEY_MASK_LSB+:32] = $urandom;
    endcase
    entry.member = 2'($urandom);
    entry.member_check = entry.member;
    entry.parity = image_parity(entry.image);
    if ($urandom % 40 == 0) begin
      entry.parity = !entry.parity;
    end
    if ($urandom % 40 == 0) begin
      entry.member_check[$urandom%2] ^= 1'b1;
    end
    return entry;
  endfunction

  function automatic match_store_t to_store(input ref_entry_t entry);
    match_store_t store;
    store.tag.member = entry.member;
    store.tag.member_check = entry.member_check;
    store.tag.parity = entry.parity;
    store.entry = match_entry_t'(entry.image);
    return store;
  endfunction

  // compare every output with the reference, in the settled part of the cycle
  task automatic check_outputs(input logic written, input int written_index);
    logic                  expect_hit;
    int                    expect_index;
    logic                  expect_parity;
    int                    expect_parity_index;
    logic [IMAGE_BITS-1:0] rd_image;
    rd_image = IMAGE_BITS'(rd_store.entry);
    if (rd_image != model[rd_index].image || rd_store.tag.member != model[rd_index].member ||
        rd_store.tag.member_check != model[rd_index].member_check ||
        rd_store.tag.parity != model[rd_index].parity) begin
      fail($sformatf("read port index %0d", rd_index));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      expect_hit = 1'b0;
      expect_index = 0;
      expect_parity = 1'b0;
      expect_parity_index = 0;
      if (req[lane].valid) begin
        for (int i = TB_ENTRIES - 1; i >= 0; i--) begin
          if (entry_matches(model[i], req[lane].epoch, req[lane].node, req[lane].key)) begin
            expect_hit   = 1'b1;
            expect_index = i;
          end
          if ((model[i].member[req[lane].epoch] || model[i].member_check[req[lane].epoch]) &&
              entry_bad(
                  model[i]
              )) begin
            expect_parity = 1'b1;
            expect_parity_index = i;
          end
        end
      end
      checks++;
      if (rsp[lane].hit != expect_hit) begin
        fail($sformatf("lane %0d hit %0b, expected %0b", lane, rsp[lane].hit, expect_hit));
      end else if (expect_hit && int'(rsp[lane].index) != expect_index) begin
        fail($sformatf("lane %0d index %0d, expected %0d", lane, rsp[lane].index, expect_index));
      end
      if (rsp[lane].parity_err != expect_parity) begin
        fail($sformatf(
             "lane %0d parity %0b, expected %0b", lane, rsp[lane].parity_err, expect_parity));
      end else if (expect_parity && int'(rsp[lane].parity_index) != expect_parity_index) begin
        fail($sformatf(
             "lane %0d parity index %0d, expected %0d",
             lane,
             rsp[lane].parity_index,
             expect_parity_index
             ));
      end
      if (DESC_BITS'(rsp[lane].action) != model[req[lane].act_index].image[DESC_BITS-1:0]) begin
        fail($sformatf("lane %0d action of entry %0d", lane, req[lane].act_index));
      end
      if (rsp[lane].action_parity_err != entry_bad(model[req[lane].act_index])) begin
        fail($sformatf(
             "lane %0d action parity of entry %0d is %0b%s",
             lane,
             req[lane].act_index,
             rsp[lane].action_parity_err,
             (written && written_index == int'(req[lane].act_index)) ?
                       ", written in the cycle before" : ""
             ));
      end
      if (expect_hit) hits++;
      if (expect_hit && lane >= HEAD_LANES) pass_hits++;
      if (expect_parity) parity_errors++;
      if (req[lane].valid && !expect_parity) clean_lookups++;
      if (written && written_index == int'(req[lane].act_index)) fresh_reads++;
    end
  endtask

  initial begin
    logic written;
    int   written_index;
    int   seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(SEED + seed - 1));
    node_pool = '{6'h01, 6'h08, 6'h11, 6'h3e};
    key_pool = '{
        32'h0000_0800,
        32'h0000_86dd,
        32'h0000_0006,
        32'h0000_0011,
        32'h1234_5678,
        32'h0000_0000
    };
    for (int i = 0; i < TB_ENTRIES; i++) begin
      model[i].image = '0;
      model[i].member = '0;
      model[i].member_check = '0;
      model[i].parity = 1'b0;
    end

    wr_en = 1'b0;
    wr_index = '0;
    wr_store = '0;
    rd_index = '0;
    req = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    written = 1'b0;
    written_index = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // drive the inputs of this cycle
      @(negedge clk);
      wr_en = ($urandom % 3) == 0;
      wr_index = ENTRY_IDX_W'($urandom);
      wr_store = '0;
      if (wr_en) begin
        ref_entry_t entry;
        entry = random_entry();
        wr_store = to_store(entry);
      end
      rd_index = ENTRY_IDX_W'($urandom);
      // the second-pass lanes are idle in alternate phases, as with the mode bit off, and the
      // head lanes are checked the same way in both
      for (int lane = 0; lane < LANES; lane++) begin
        req[lane].valid = ($urandom % 8) != 0;
        if (lane >= HEAD_LANES && ((cycle / PHASE_CYCLES) % 2 == 0)) begin
          req[lane].valid = 1'b0;
          idle_pass_cycles++;
        end
        req[lane].epoch = 1'($urandom);
        req[lane].node  = node_pool[$urandom%4];
        req[lane].key   = ($urandom % 4 == 0) ? $urandom : key_pool[$urandom%6];
        // half the reads go to the entry written in the cycle before
        if (written && ($urandom % 2 == 0)) begin
          req[lane].act_index = ENTRY_IDX_W'(written_index);
        end else begin
          req[lane].act_index = ENTRY_IDX_W'($urandom);
        end
      end
      #1;
      check_outputs(written, written_index);

      // the write takes effect at the edge
      @(posedge clk);
      if (wr_en) begin
        model[wr_index].image = IMAGE_BITS'(wr_store.entry);
        model[wr_index].member = wr_store.tag.member;
        model[wr_index].member_check = wr_store.tag.member_check;
        model[wr_index].parity = wr_store.tag.parity;
        if (wr_store.tag.member != wr_store.tag.member_check) copy_errors++;
      end
      written = wr_en;
      written_index = int'(wr_index);
    end

    $display("%0d checks, %0d hits, %0d parity errors, %0d clean lookups, %0d copy mismatches",
             checks, hits, parity_errors, clean_lookups, copy_errors);
    $display("%0d action reads of the entry written in the cycle before", fresh_reads);
    $display("%0d second-pass hits, %0d cycles with that lane idle", pass_hits, idle_pass_cycles);
    if (hits == 0 || parity_errors == 0 || clean_lookups == 0 || copy_errors == 0 ||
        fresh_reads == 0 || pass_hits == 0 || idle_pass_cycles == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST xmatch PASS");
    end else begin
      $display("TEST xmatch FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST xmatch FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
