module tb_digest;
  import rpe_pkg::*;

  // register map as the interface document gives it
  localparam logic [11:0] A_EPOCH = 12'h010;
  localparam logic [11:0] A_COMMIT = 12'h014;
  localparam logic [11:0] A_TBL_CMD = 12'h020;
  localparam logic [11:0] A_TBL_DATA = 12'h040;
  localparam logic [11:0] A_DIGEST_CTRL = 12'h0c0;
  localparam logic [11:0] A_DIGEST_STATUS = 12'h0c4;
  localparam logic [11:0] A_DIGEST0 = 12'h0e0;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  localparam int C_READ = 1;
  localparam int C_WRITE = 2;
  localparam int C_SET_IDLE = 4;
  localparam int C_CLEAR_IDLE = 5;

  localparam int T_MATCH = 0;
  localparam int T_ROOT = 1;
  localparam int T_HASH = 4;

  localparam logic [31:0] STATUS_BUSY = 32'h1;
  localparam logic [31:0] STATUS_VALID = 32'h2;

  // digest bound of the interface specification
  localparam int SCAN_ENTRIES = STAGES * ENTRIES + 8 + 8 + 4 + 8;
  localparam int BLOCK_CYCLES = 66;
  localparam int BOUND_EXTRA = 18;

`ifdef RPE_CONFIG_SMALL
  localparam string NAME = "tb_digest_small";
`else
  localparam string NAME = "tb_digest";
`endif

  localparam longint WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  string first_error = "";

  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    $display("[%0d] error: %s", cycle, what);
  endfunction

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic settle();
    #1;
  endtask

  typedef logic [7:0][31:0] hash_t;

  function automatic string hash_text(hash_t hash);
    string text = "";
    for (int i = 0; i < 8; i++) text = {text, $sformatf("%08x", hash[i])};
    return text;
  endfunction

  // padding and compression alone
  logic               core_start = 1'b0;
  logic               word_valid = 1'b0;
  logic               word_ready;
  logic  [31:0]       word = '0;
  logic               message_end = 1'b0;
  logic               pad_valid;
  logic  [15:0][31:0] pad_block;
  logic               pad_last;
  logic               direct = 1'b0;
  logic               direct_valid = 1'b0;
  logic  [15:0][31:0] direct_block = '0;
  logic               core_ready;
  hash_t              core_hash;
  logic               core_done;

  rpe_sha256_pad u_pad (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (core_start),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word       (word),
      .message_end(message_end),
      .block_valid(pad_valid),
      .block_ready(core_ready && !direct),
      .block      (pad_block),
      .block_last (pad_last)
  );

  rpe_sha256_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (core_start),
      .block_valid(direct ? direct_valid : pad_valid),
      .block_ready(core_ready),
      .block      (direct ? direct_block : pad_block),
      .block_last (direct ? 1'b1 : pad_last),
      .hash       (core_hash),
      .hash_done  (core_done)
  );

  task automatic pulse_core_start();
    core_start = 1'b1;
    tick();
    core_start = 1'b0;
  endtask

  task automatic wait_core_done(output longint done_at);
    settle();
    while (!core_done) begin
      tick();
      settle();
    end
    done_at = cycle;
    tick();
  endtask

  // one padded block straight into the compression
  task automatic run_block(logic [15:0][31:0] block, hash_t expected);
    longint done_at;
    direct = 1'b1;
    pulse_core_start();
    direct_block = block;
    direct_valid = 1'b1;
    settle();
    while (!core_ready) begin
      tick();
      settle();
    end
    tick();
    direct_valid = 1'b0;
    wait_core_done(done_at);
    if (core_hash !== expected) begin
      fail($sformatf("block hash %s, expected %s", hash_text(core_hash), hash_text(expected)));
    end
    direct = 1'b0;
  endtask

  // a message of whole words through the padding, with random gaps
  task automatic run_message(int count, logic [31:0] words[$], hash_t expected);
    longint started;
    longint done_at;
    int blocks = (count + 3 + 15) / 16;
    pulse_core_start();
    started = cycle;
    for (int i = 0; i < count; i++) begin
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 20) : 0) tick();
      word_valid = 1'b1;
      word = words[i];
      settle();
      while (!word_ready) begin
        tick();
        settle();
      end
      tick();
      word_valid = 1'b0;
    end
    repeat ($urandom_range(0, 4)) tick();
    message_end = 1'b1;
    tick();
    message_end = 1'b0;
    wait_core_done(done_at);
    if (core_hash !== expected) begin
      fail($sformatf(
           "message of %0d words hashed %s, expected %s",
           count,
           hash_text(
               core_hash
           ),
           hash_text(
               expected
           )
           ));
    end
    if (count == 300) begin
      $display("[%0d] %0d words, %0d blocks in %0d cycles", cycle, count, blocks,
               done_at - started);
    end
  endtask

  string vectors;

  task automatic test_core();
    int file;
    int count;
    logic [15:0][31:0] block;
    logic [31:0] words[$];
    logic [31:0] value;
    hash_t expected;
    int tests = 0;

    file = $fopen({vectors, "/blocks.txt"}, "r");
    if (file == 0) begin
      fail("no blocks.txt");
      return;
    end
    while ($fscanf(
        file, "%h", value
    ) == 1) begin
      block[0] = value;
      for (int i = 1; i < 16; i++) void'($fscanf(file, "%h", block[i]));
      for (int i = 0; i < 8; i++) void'($fscanf(file, "%h", expected[i]));
      run_block(block, expected);
      tests++;
    end
    $fclose(file);

    file = $fopen({vectors, "/messages.txt"}, "r");
    if (file == 0) begin
      fail("no messages.txt");
      return;
    end
    while ($fscanf(
        file, "%d", count
    ) == 1) begin
      words.delete();
      for (int i = 0; i < count; i++) begin
        void'($fscanf(file, "%h", value));
        words.push_back(value);
      end
      for (int i = 0; i < 8; i++) void'($fscanf(file, "%h", expected[i]));
      run_message(count, words, expected);
      tests++;
    end
    $fclose(file);
    if (tests < 30) fail($sformatf("only %0d core vectors", tests));
  endtask

  // configuration block with the real table storage
  logic        awvalid = 1'b0;
  logic        awready;
  logic [11:0] awaddr = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [31:0] wdata = '0;
  logic        bvalid;
  logic        bready = 1'b0;
  logic [ 1:0] bresp;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [11:0] araddr = '0;
  logic        rvalid;
  logic        rready = 1'b0;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  rpe_tbl_if tbl_if ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_report_if report_if[LANES] ();

  for (genvar s = 0; s < LANES; s++) begin : g_report
    assign report_if[s].report = '0;
  end

  // match storage in place of the bank, read the way the bank reads it
  match_store_t bank[STAGES][ENTRIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        for (int i = 0; i < ENTRIES; i++) bank[s][i] <= '0;
      end
    end else if (tbl_if.wr_en) begin
      bank[tbl_if.wr_stage][tbl_if.wr_index] <= tbl_if.wr_store;
    end
  end

  assign tbl_if.rd_store = (int'(tbl_if.rd_stage) < STAGES) ? bank[tbl_if.rd_stage][tbl_if.rd_index] : '0;

  rpe_cfg u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .irq           (irq),
      .tbl           (tbl_if.cfg),
      .prof          (prof_if.cfg),
      .epoch         (epoch_if.cfg),
      .advance       (1'b1),
      .report        (report_if),
      .tx_start      ('0),
      .tx_end        ('0),
      .tx_l4         ('0),
      .tx_ip_length  ('0),
      .rx_dropped    (32'd0),
      .rx_truncated  (32'd0),
      .rx_stray      (32'd0)
  );

  // one packet in flight holds the drain open
  initial begin
    epoch_if.admit        = '0;
    epoch_if.admit_epoch  = 1'b0;
    epoch_if.depart       = '0;
    epoch_if.depart_epoch = '0;
  end

  task automatic admit_packet(output logic epoch);
    epoch = epoch_if.active;
    epoch_if.admit_epoch = epoch;
    epoch_if.admit = 2'b01;
    tick();
    epoch_if.admit = 2'b00;
  endtask

  task automatic depart_packet(input logic epoch);
    epoch_if.depart_epoch = {1'b0, epoch};
    epoch_if.depart = 2'b01;
    tick();
    epoch_if.depart = 2'b00;
  endtask

  // AXI4-Lite master, address and data together
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = addr;
    wdata   = data;
    settle();
    while (!(awready && wready)) begin
      tick();
      settle();
    end
    tick();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    settle();
    while (!bvalid) begin
      tick();
      settle();
    end
    resp = bresp;
    tick();
    bready = 1'b0;
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    arvalid = 1'b1;
    araddr  = addr;
    settle();
    while (!arready) begin
      tick();
      settle();
    end
    tick();
    arvalid = 1'b0;
    rready  = 1'b1;
    settle();
    while (!rvalid) begin
      tick();
      settle();
    end
    data = rdata;
    resp = rresp;
    tick();
    rready = 1'b0;
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    write_reg(addr, data, resp);
    if (resp !== expected) begin
      fail($sformatf("%s: write %03x gave %0d, expected %0d", what, addr, resp, expected));
    end
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic [1:0] expected, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_reg(addr, data, resp);
    if (data !== value || resp !== expected) begin
      fail($sformatf(
           "%s: read %03x gave %08x/%0d, expected %08x/%0d", what, addr, data, resp, value, expected
           ));
    end
  endtask

  function automatic logic [31:0] cmd_word(int code, int table_id, int stage, int index);
    return {4'(code), 4'(table_id), 4'd0, 4'(stage), 8'd0, 8'(index)};
  endfunction

  task automatic expect_command(int code, int table_id, int stage, int index, logic [1:0] expected,
                                string what);
    expect_write(A_TBL_CMD, cmd_word(code, table_id, stage, index), expected, what);
  endtask

  task automatic expect_digest(hash_t expected, string what);
    expect_read(A_DIGEST_STATUS, STATUS_VALID, OKAY, what);
    for (int i = 0; i < 8; i++) begin
      expect_read(A_DIGEST0 + 12'(4 * i), expected[i], OKAY, what);
    end
  endtask

  task automatic expect_no_digest(string what);
    expect_read(A_DIGEST_STATUS, 32'h0, OKAY, what);
    for (int i = 0; i < 8; i++) expect_read(A_DIGEST0 + 12'(4 * i), 32'h0, OKAY, what);
  endtask

  task automatic wait_drain();
    logic [31:0] data;
    logic [ 1:0] resp;
    do read_reg(A_EPOCH, data, resp); while (data[1]);
  endtask

  // poll until the digest is done, and return the cycles it took
  task automatic wait_digest(output longint cycles);
    logic [31:0] data;
    logic [1:0] resp;
    longint started = cycle;
    do read_reg(A_DIGEST_STATUS, data, resp); while (data[0]);
    cycles = cycle - started;
  endtask

  // start in cycle c and read DIGEST_STATUS every other cycle from c+1+phase, returning the offset
  // of the first read with busy clear. Phases 0 and 1 together give that cycle exactly.
  task automatic time_digest(input int phase, output longint cycles);
    longint started;
    longint taken;
    logic [31:0] data;
    logic first = 1'b1;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = A_DIGEST_CTRL;
    wdata   = 32'h1;
    settle();
    while (!(awready && wready)) begin
      tick();
      settle();
    end
    started = cycle;
    tick();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    settle();
    if (!bvalid || bresp !== OKAY) fail("timed start not answered OKAY in cycle c+1");
    repeat (phase) tick();
    arvalid = 1'b1;
    araddr  = A_DIGEST_STATUS;
    rready  = 1'b1;
    do begin
      settle();
      while (!arready) begin
        tick();
        settle();
      end
      taken = cycle;
      tick();
      settle();
      data = rdata;
      if (first && !data[0]) fail("timed digest not busy at the first poll");
      first = 1'b0;
    end while (data[0]);
    arvalid = 1'b0;
    tick();
    bready = 1'b0;
    rready = 1'b0;
    cycles = taken - started;
  endtask

  // requests the digest refuses or that it blocks while it runs
  task automatic poke_running();
    logic [31:0] epoch_before;
    logic [ 1:0] resp;
    expect_read(A_DIGEST_STATUS, STATUS_BUSY, OKAY, "busy status");
    read_reg(A_EPOCH, epoch_before, resp);
    if (epoch_before[2] !== 1'b1) fail("EPOCH digest bit clear while running");
    expect_read(A_DIGEST0, 32'h0, OKAY, "digest word while running");
    expect_write(A_DIGEST_CTRL, 32'h1, SLVERR, "start while running");
    expect_write(A_COMMIT, 32'h1, SLVERR, "commit while running");
    expect_command(C_READ, T_ROOT, 0, 0, SLVERR, "read while running");
    expect_command(C_WRITE, T_MATCH, 4 % STAGES, 4 % ENTRIES, SLVERR, "write while running");
    expect_command(C_SET_IDLE, T_MATCH, 4 % STAGES, 4 % ENTRIES, SLVERR, "set while running");
    expect_command(C_CLEAR_IDLE, T_MATCH, 0, 0, SLVERR, "clear while running");
    expect_read(A_EPOCH, epoch_before, OKAY, "EPOCH unchanged");
  endtask

  // register steps and digests against the hashlib image
  hash_t empty_hash;
  hash_t last_hash;
  logic  have_empty = 1'b0;

  task automatic test_image();
    int file;
    string step;
    int table_id;
    int stage;
    int index;
    int word_index;
    logic [31:0] value;
    int poke;
    int words;
    hash_t expected;
    longint cycles;
    longint timed[2];
    longint bound;
    int blocks;
    int digests = 0;

    file = $fopen({vectors, "/image.txt"}, "r");
    if (file == 0) begin
      fail("no image.txt");
      return;
    end
    while ($fscanf(
        file, "%s", step
    ) == 1) begin
      case (step)
        "T": begin
          void'($fscanf(file, "%d %h", word_index, value));
          expect_write(A_TBL_DATA + 12'(4 * word_index), value, OKAY, "staging");
        end
        "W", "S", "C": begin
          void'($fscanf(file, "%d %d %d", table_id, stage, index));
          expect_command((step == "W") ? C_WRITE : (step == "S") ? C_SET_IDLE : C_CLEAR_IDLE,
                         table_id, stage, index, OKAY, "image step");
        end
        "X": begin
          void'($fscanf(file, "%d %d %d", table_id, stage, index));
          expect_command(C_WRITE, table_id, stage, index, SLVERR, "refused image step");
        end
        "K": begin
          expect_write(A_COMMIT, 32'h1, OKAY, "commit");
          wait_drain();
        end
        "D": begin
          void'($fscanf(file, "%d %d", poke, words));
          for (int i = 0; i < 8; i++) void'($fscanf(file, "%h", expected[i]));
          expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "start");
          if (poke != 0) poke_running();
          wait_digest(cycles);
          expect_digest(expected, $sformatf("digest %0d", digests));
          expect_read(A_EPOCH, {29'd0, 1'b0, 1'b0, epoch_if.active}, OKAY, "EPOCH after digest");

          // the same image again, timed from the start write
          time_digest(0, timed[0]);
          expect_digest(expected, $sformatf("digest %0d timed", digests));
          time_digest(1, timed[1]);
          expect_digest(expected, $sformatf("digest %0d timed again", digests));
          if (timed[0] - timed[1] != 1 && timed[1] - timed[0] != 1) begin
            fail($sformatf("timed digests of one image in c+%0d and c+%0d", timed[0], timed[1]));
          end
          cycles = (timed[0] < timed[1]) ? timed[0] : timed[1];
          blocks = (words + 3 + 15) / 16;
          bound  = longint'(blocks) * BLOCK_CYCLES + SCAN_ENTRIES + BOUND_EXTRA;
          $display("[%0d] digest of %0d words, %0d blocks, busy clear from c+%0d, bound c+%0d",
                   cycle, words, blocks, cycles, bound);
          if (cycles > bound) begin
            fail($sformatf("%0d words clear at c+%0d, bound c+%0d", words, cycles, bound));
          end
          if (!have_empty) begin
            empty_hash = expected;
            have_empty = 1'b1;
          end
          last_hash = expected;
          digests++;
        end
        "E": break;
        default: fail({"unknown image step ", step});
      endcase
    end
    $fclose(file);
    if (digests < 5) fail($sformatf("only %0d digests", digests));
  endtask

  // valid against reads, writes, commits and a new start
  task automatic test_valid();
    longint cycles;
    logic   epoch;
    expect_digest(last_hash, "valid after the last digest");
    expect_command(C_READ, T_ROOT, 0, 3, OKAY, "read after digest");
    expect_digest(last_hash, "valid after a read");
    expect_command(C_WRITE, 5, 0, 0, SLVERR, "refused command after digest");
    expect_digest(last_hash, "valid after a refused command");
    // field 0 in area 7
    expect_write(A_TBL_DATA, 32'h0000_1e00, OKAY, "staging past a hash limit");
    expect_command(C_WRITE, T_HASH, 0, 6, SLVERR, "hash profile past a limit after digest");
    expect_digest(last_hash, "valid after a hash profile refused in cycle c");
    expect_write(A_COMMIT, 32'h0, OKAY, "commit write of zero");
    expect_digest(last_hash, "valid after a commit write of zero");
    expect_command(C_CLEAR_IDLE, T_MATCH, 7 % STAGES, 7 % ENTRIES, OKAY, "clear after digest");
    expect_no_digest("valid after a clear");

    // a commit clears it
    expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "start");
    wait_digest(cycles);
    expect_read(A_DIGEST_STATUS, STATUS_VALID, OKAY, "valid before commit");
    expect_write(A_COMMIT, 32'h1, OKAY, "commit after digest");
    expect_no_digest("valid after a commit");

    // a start refused during the drain, then accepted when it ends
    wait_drain();
    expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "start");
    wait_digest(cycles);
    admit_packet(epoch);
    expect_write(A_COMMIT, 32'h1, OKAY, "commit with a packet in flight");
    expect_write(A_DIGEST_CTRL, 32'h1, SLVERR, "start during the drain");
    expect_no_digest("start refused during the drain");
    repeat (20) tick();
    expect_write(A_DIGEST_CTRL, 32'h1, SLVERR, "start during a long drain");
    depart_packet(epoch);
    wait_drain();
    expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "start after the drain");
    expect_write(A_DIGEST_CTRL, 32'h1, SLVERR, "second start");
    wait_digest(cycles);
    expect_read(A_DIGEST_STATUS, STATUS_VALID, OKAY, "valid after drain");

    // a start clears it until the new digest is done
    expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "restart");
    expect_read(A_DIGEST0 + 12'd4, 32'h0, OKAY, "digest word after restart");
    wait_digest(cycles);
    expect_read(A_DIGEST_STATUS, STATUS_VALID, OKAY, "valid after restart");
  endtask

  // the block's register window
  task automatic test_registers();
    logic [11:0] unmapped[6] = '{12'h0c8, 12'h0cc, 12'h0d0, 12'h0d4, 12'h0d8, 12'h0dc};
    foreach (unmapped[i]) begin
      expect_read(unmapped[i], 32'h0, SLVERR, "unmapped digest word");
      expect_write(unmapped[i], 32'h1, SLVERR, "unmapped digest word");
    end
    expect_read(A_DIGEST_CTRL, 32'h0, OKAY, "DIGEST_CTRL read");
    expect_write(A_DIGEST_STATUS, 32'h1, SLVERR, "DIGEST_STATUS write");
    for (int i = 0; i < 8; i++) begin
      expect_write(A_DIGEST0 + 12'(4 * i), 32'h1, SLVERR, "DIGEST write");
    end
    expect_write(A_DIGEST_CTRL, 32'h0, OKAY, "DIGEST_CTRL write of zero");
    expect_read(A_DIGEST_STATUS, STATUS_VALID, OKAY, "no start from zero");
    expect_write(A_DIGEST_CTRL, 32'hffff_fffe, OKAY, "DIGEST_CTRL write without bit 0");
    expect_read(A_DIGEST_STATUS, STATUS_VALID, OKAY, "no start without bit 0");
  endtask

  task automatic apply_reset(int cycles);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    rst_n   = 1'b0;
    tick();
    repeat (cycles) tick();
    rst_n = 1'b1;
    tick();
  endtask

  // reset in mid-digest, then a read or a start in the first cycle after it
  task automatic test_reset_midway();
    longint cycles;
    logic [1:0] resp;
    expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "start before reset");
    repeat (300) tick();
    expect_read(A_DIGEST_STATUS, STATUS_BUSY, OKAY, "busy before reset");
    apply_reset(2);
    arvalid = 1'b1;
    araddr  = A_DIGEST_STATUS;
    settle();
    if (!arready) fail("read not accepted in the first cycle after reset");
    expect_read(A_DIGEST_STATUS, 32'h0, OKAY, "status after reset");
    expect_read(A_EPOCH, 32'h0, OKAY, "EPOCH after reset");
    expect_no_digest("after reset");

    // tables are empty after reset, so the image is the empty message
    expect_command(C_SET_IDLE, T_MATCH, 0, 1, OKAY, "member before reset");
    expect_write(A_DIGEST_CTRL, 32'h1, OKAY, "start before reset");
    repeat (5) tick();
    apply_reset(1);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = A_DIGEST_CTRL;
    wdata   = 32'h1;
    settle();
    if (!(awready && wready)) fail("write not accepted in the first cycle after reset");
    write_reg(A_DIGEST_CTRL, 32'h1, resp);
    if (resp !== OKAY) fail("start in the first cycle after reset refused");
    wait_digest(cycles);
    expect_digest(empty_hash, "empty image after reset");
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20263 + 32'(seed) - 1));
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/unit/digest/vectors";
    apply_reset(4);
    $display("[%0d] core", cycle);
    test_core();
    $display("[%0d] image", cycle);
    test_image();
    $display("[%0d] valid", cycle);
    test_valid();
    $display("[%0d] registers", cycle);
    test_registers();
    $display("[%0d] reset_midway", cycle);
    test_reset_midway();
    tick();
    if (errors == 0) begin
      $display("TEST %s PASS", NAME);
      $finish;
    end else begin
      $display("TEST %s FAIL %0d errors, first: %s", NAME, errors, first_error);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST %s FAIL watchdog at cycle %0d", NAME, cycle);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST %s FAIL stopped at the first mismatch", NAME);
      $fatal(1);
    end
  end

endmodule
