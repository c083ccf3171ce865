module tb_root_lookup;
  import rpe_pkg::*;

  // root image as the interface document gives it
  localparam int IMAGE_BITS = 373;
  localparam int PORT_SET_LSB = 357;
  localparam int TB_ROOTS = 8;
  localparam int TB_PORTS = 16;
  localparam int LANES = 2;
  localparam int SEED = 13;
  localparam int ROUNDS = 20000;

  typedef struct {
    logic [IMAGE_BITS-1:0] image;
    logic [1:0]            member;
    logic [1:0]            member_check;
    logic                  parity;
  } ref_entry_t;

  root_store_t [  TB_ROOTS-1:0]             root;
  logic                                     epoch;
  logic        [     LANES-1:0][PORT_W-1:0] port;
  logic        [     LANES-1:0]             hit;
  root_entry_t [     LANES-1:0]             entry;
  logic                                     parity_err;
  logic        [ROOT_IDX_W-1:0]             par_index;

  ref_entry_t                               model             [TB_ROOTS];

  int                                       errors = 0;
  int                                       hits = 0;
  int                                       misses = 0;
  int                                       parity_errors = 0;
  int                                       clean_lookups = 0;
  int                                       copy_errors = 0;
  int                                       inverted = 0;
  string                                    first_error = "";

  rpe_root_lookup u_dut (
      .root      (root),
      .epoch     (epoch),
      .port      (port),
      .hit       (hit),
      .entry     (entry),
      .parity_err(parity_err),
      .par_index (par_index)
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

  // random entry, sometimes with inverted parity or a mismatched membership copy
  function automatic ref_entry_t random_entry();
    ref_entry_t entry;
    logic [(IMAGE_BITS/32+1)*32-1:0] bits;
    for (int w = 0; w <= IMAGE_BITS / 32; w++) begin
      bits[w*32+:32] = $urandom;
    end
    entry.image = IMAGE_BITS'(bits);
    // sparse port sets, so that lower entries often miss
    entry.image[PORT_SET_LSB+:16] = 16'($urandom) & 16'($urandom) & 16'($urandom);
    entry.member = 2'($urandom);
    entry.member_check = entry.member;
    entry.parity = image_parity(entry.image);
    if ($urandom % 24 == 0) begin
      entry.parity = !entry.parity;
    end
    if ($urandom % 24 == 0) begin
      entry.member_check[$urandom%2] ^= 1'b1;
    end
    return entry;
  endfunction

  function automatic root_store_t to_store(input ref_entry_t entry);
    root_store_t store;
    store.tag.member = entry.member;
    store.tag.member_check = entry.member_check;
    store.tag.parity = entry.parity;
    store.entry = root_entry_t'(entry.image);
    return store;
  endfunction

  task automatic check_outputs();
    logic expect_parity;
    int   expect_parity_index;
    expect_parity = 1'b0;
    expect_parity_index = 0;
    for (int i = TB_ROOTS - 1; i >= 0; i--) begin
      if ((model[i].member[epoch] || model[i].member_check[epoch]) && entry_bad(model[i])) begin
        expect_parity = 1'b1;
        expect_parity_index = i;
      end
    end
    if (parity_err != expect_parity) begin
      fail($sformatf("parity %0b, expected %0b", parity_err, expect_parity));
    end else if (expect_parity && int'(par_index) != expect_parity_index) begin
      fail($sformatf("parity index %0d, expected %0d", par_index, expect_parity_index));
    end
    if (expect_parity) parity_errors++;
    else clean_lookups++;

    for (int lane = 0; lane < LANES; lane++) begin
      logic expect_hit;
      int   expect_index;
      expect_hit   = 1'b0;
      expect_index = 0;
      for (int i = TB_ROOTS - 1; i >= 0; i--) begin
        if (model[i].member[epoch] && model[i].image[PORT_SET_LSB+int'(port[lane])]) begin
          expect_hit   = 1'b1;
          expect_index = i;
        end
      end
      if (hit[lane] != expect_hit) begin
        fail($sformatf(
             "lane %0d port %0d hit %0b, expected %0b", lane, port[lane], hit[lane], expect_hit));
      end else if (expect_hit && IMAGE_BITS'(entry[lane]) != model[expect_index].image) begin
        fail($sformatf(
             "lane %0d port %0d entry differs from root %0d", lane, port[lane], expect_index));
      end
      if (expect_hit) hits++;
      else misses++;
    end
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(SEED + seed - 1));
    for (int i = 0; i < TB_ROOTS; i++) begin
      model[i] = random_entry();
      root[i]  = to_store(model[i]);
    end

    for (int round = 0; round < ROUNDS; round++) begin
      // rewrite a few entries through the store
      for (int n = $urandom % 3; n > 0; n--) begin
        automatic int index = $urandom % TB_ROOTS;
        model[index] = random_entry();
        root[index]  = to_store(model[index]);
        if (model[index].member != model[index].member_check) copy_errors++;
        if (image_parity(model[index].image) != model[index].parity) inverted++;
      end
      epoch = 1'($urandom);
      for (int lane = 0; lane < LANES; lane++) begin
        port[lane] = PORT_W'($urandom % TB_PORTS);
      end
      #1;
      check_outputs();
    end

    $display("%0d hits, %0d misses, %0d parity errors, %0d clean lookups", hits, misses,
             parity_errors, clean_lookups);
    $display("%0d entries written with inverted parity, %0d with mismatched copies", inverted,
             copy_errors);
    if (hits == 0 || misses == 0 || parity_errors == 0 || clean_lookups == 0 ||
        copy_errors == 0 || inverted == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST root_lookup PASS");
    end else begin
      $display("TEST root_lookup FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
