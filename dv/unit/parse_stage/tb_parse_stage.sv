module tb_parse_stage;
  import rpe_pkg::*;

  localparam int STAGE_A = 4;
  localparam int STAGE_B = STAGES - 1;
  localparam int STAGE_C = 0;
  localparam int STAGE_D = STAGE_A;
  localparam int STAGE_E = STAGE_B;
  localparam int MAX_VECTORS = 8192;
  localparam int TB_ENTRIES = 4;
  localparam int SEED = 7;

  typedef struct packed {
    logic [EPOCHS-1:0] member;
    logic              action_bad;
    logic [NODE_W-1:0] node_value;
    logic [NODE_W-1:0] node_mask;
    logic [KEY_W-1:0]  key_value;
    logic [KEY_W-1:0]  key_mask;
    desc_t             action;
  } tb_entry_t;

  typedef struct packed {
    logic [EPOCHS-1:0] member;
    logic              good;
  } tb_hash_t;

  typedef struct packed {
    logic                       lookup_bad;
    tb_entry_t [TB_ENTRIES-1:0] entry;
  } tb_table_t;

  logic                                        clk;
  logic                                        rst_n;
  logic                                        advance;

  logic                                        mode_in;
  slot_t                                       slot_in;
  slot_t                                       slot_out_a;
  slot_t                                       slot_out_b;
  slot_t                                       slot_out_c;
  slot_t                                       slot_out_d;
  slot_t                                       slot_out_e;
  match_req_t                                  match_req_a;
  match_req_t                                  match_req_b;
  match_req_t                                  match_req_c;
  match_req_t                                  match_req_d;
  match_req_t                                  match_req_e;
  match_rsp_t                                  match_rsp_a;
  match_rsp_t                                  match_rsp_b;
  match_rsp_t                                  match_rsp_c;
  match_rsp_t                                  match_rsp_d;
  match_rsp_t                                  match_rsp_e;
  flag_store_t [FLAG_PROFILES-1:0]             flag_prof;
  tlv_store_t  [ TLV_PROFILES-1:0]             tlv_prof;
  tb_hash_t    [HASH_PROFILES-1:0]             hash_prof;
  logic        [HASH_PROFILES-1:0][EPOCHS-1:0] hash_member;
  logic        [HASH_PROFILES-1:0]             hash_good;

  slot_t                                       vec_in      [MAX_VECTORS];
  slot_t                                       vec_a       [MAX_VECTORS];
  slot_t                                       vec_b       [MAX_VECTORS];
  slot_t                                       vec_c       [MAX_VECTORS];
  slot_t                                       vec_d       [MAX_VECTORS];
  slot_t                                       vec_e       [MAX_VECTORS];
  logic                                        vec_mode    [MAX_VECTORS];
  flag_store_t [FLAG_PROFILES-1:0]             vec_flag    [MAX_VECTORS];
  tlv_store_t  [ TLV_PROFILES-1:0]             vec_tlv     [MAX_VECTORS];
  tb_hash_t    [HASH_PROFILES-1:0]             vec_hash    [MAX_VECTORS];
  tb_table_t                                   vec_table   [MAX_VECTORS];
  logic                                        checked     [MAX_VECTORS];
  logic                                        dropped     [MAX_VECTORS];

  int                                          vectors;
  int                                          next_vector;
  int                                          id_in;
  int                                          id_1;
  int                                          id_2;
  int                                          id_3;
  int                                          errors;
  int                                          cycles;
  int                                          stalls;
  int                                          finished;
  int                                          resets;
  string                                       vector_dir;

  rpe_parse_stage #(
      .STAGE(STAGE_A)
  ) u_stage_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .pass_enable(mode_in),
      .slot_in    (slot_in),
      .slot_out   (slot_out_a),
      .match_req  (match_req_a),
      .match_rsp  (match_rsp_a),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
  );

  rpe_parse_stage #(
      .STAGE(STAGE_B)
  ) u_stage_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .pass_enable(mode_in),
      .slot_in    (slot_in),
      .slot_out   (slot_out_b),
      .match_req  (match_req_b),
      .match_rsp  (match_rsp_b),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
  );

  rpe_parse_stage #(
      .STAGE(STAGE_C)
  ) u_stage_c (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .pass_enable(mode_in),
      .slot_in    (slot_in),
      .slot_out   (slot_out_c),
      .match_req  (match_req_c),
      .match_rsp  (match_rsp_c),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
  );

  // second-pass stages
  rpe_parse_stage #(
      .STAGE(STAGE_D),
      .PASS (1)
  ) u_stage_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .pass_enable(mode_in),
      .slot_in    (slot_in),
      .slot_out   (slot_out_d),
      .match_req  (match_req_d),
      .match_rsp  (match_rsp_d),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
  );

  rpe_parse_stage #(
      .STAGE(STAGE_E),
      .PASS (1)
  ) u_stage_e (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .pass_enable(mode_in),
      .slot_in    (slot_in),
      .slot_out   (slot_out_e),
      .match_req  (match_req_e),
      .match_rsp  (match_rsp_e),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
  );

  // behavioural transition table, lowest matching member entry wins
  function automatic match_rsp_t respond(input match_req_t req, input int compare_id,
                                         input int action_id);
    match_rsp_t rsp;
    tb_table_t  table_now;
    rsp = '0;
    if (compare_id >= 0 && req.valid) begin
      table_now = vec_table[compare_id];
      rsp.parity_err = table_now.lookup_bad;
      for (int i = TB_ENTRIES - 1; i >= 0; i--) begin
        if (table_now.entry[i].member[req.epoch] &&
            (((req.node ^ table_now.entry[i].node_value) & table_now.entry[i].node_mask) == 0) &&
            (((req.key ^ table_now.entry[i].key_value) & table_now.entry[i].key_mask) == 0)) begin
          rsp.hit   = 1'b1;
          rsp.index = ENTRY_IDX_W'(i);
        end
      end
    end
    if (action_id >= 0 && int'(req.act_index) < TB_ENTRIES) begin
      table_now = vec_table[action_id];
      rsp.action = table_now.entry[req.act_index].action;
      rsp.action_parity_err = table_now.entry[req.act_index].action_bad;
    end
    return rsp;
  endfunction

  always_comb begin
    match_rsp_a = respond(match_req_a, id_1, id_2);
    match_rsp_b = respond(match_req_b, id_1, id_2);
    match_rsp_c = respond(match_req_c, id_1, id_2);
    match_rsp_d = respond(match_req_d, id_1, id_2);
    match_rsp_e = respond(match_req_e, id_1, id_2);
  end

  always_comb begin
    flag_prof = '0;
    tlv_prof  = '0;
    hash_prof = '0;
    if (id_in >= 0) begin
      flag_prof = vec_flag[id_in];
      tlv_prof  = vec_tlv[id_in];
      hash_prof = vec_hash[id_in];
    end
    for (int i = 0; i < HASH_PROFILES; i++) begin
      hash_member[i] = hash_prof[i].member;
      hash_good[i]   = hash_prof[i].good;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void report(input string label, input int id, input slot_t got,
                                 input slot_t want);
    $display("mismatch %s vector %0d at cycle %0d", label, id, cycles);
    $display("  running %0d/%0d exc %0d/%0d cond %0d/%0d parity %0d/%0d", got.running, want.running,
             got.exc, want.exc, got.cond_code, want.cond_code, got.parity_err, want.parity_err);
    $display("  validator %0d/%0d rule %0d/%0d", got.validator, want.validator,
             got.validation_rule, want.validation_rule);
    $display("  cursor %0d/%0d hdr_count %0d/%0d depth %0d/%0d stop %0d,%0d/%0d,%0d", got.cursor,
             want.cursor, got.hdr_count, want.hdr_count, got.depth, want.depth, got.stop_node,
             got.stop_cursor, want.stop_node, want.stop_cursor);
    $display("  desc %0d count %0d", got.desc == want.desc, got.count == want.count);
    for (int k = 0; k < STAGES; k++) begin
      for (int r = 0; r < RULES; r++) begin
        if (got.records[k][r] != want.records[k][r]) begin
          $display("  record %0d.%0d %h/%h", k, r, got.records[k][r], want.records[k][r]);
        end
      end
      if (got.regions[k] != want.regions[k]) begin
        $display("  region %0d %h/%h", k, got.regions[k], want.regions[k]);
      end
    end
    for (int k = 0; k < STAGES; k++) begin
      if (got.hash_trail[k] != want.hash_trail[k]) begin
        $display("  hash choice %0d %h/%h", k, got.hash_trail[k], want.hash_trail[k]);
      end
    end
    if (got.par != want.par) begin
      $display("  parity report %h/%h", got.par, want.par);
    end
    if (got.csum.ip != want.csum.ip) begin
      $display("  ip layer %h/%h", got.csum.ip, want.csum.ip);
    end
    for (int i = 0; i < IP4_CHECKS; i++) begin
      if (got.csum.ip4[i] != want.csum.ip4[i]) begin
        $display("  ipv4 check %0d %h/%h", i, got.csum.ip4[i], want.csum.ip4[i]);
      end
    end
    for (int i = 0; i < L4_CHECKS; i++) begin
      if (got.csum.l4[i] != want.csum.l4[i]) begin
        $display("  l4 check %0d %h/%h", i, got.csum.l4[i], want.csum.l4[i]);
      end
    end
    if (got.csum.outer != want.csum.outer) begin
      $display("  outer check %h/%h", got.csum.outer, want.csum.outer);
    end
  endfunction

  // a walk that ends in the stage may leave any descriptor and cursor in
  // the slot, because nothing reads them past the stop point, but a walk
  // handed over resumes from both
  function automatic slot_t visible(input slot_t got, input slot_t want, input slot_t sent);
    slot_t result;
    result = got;
    if (sent.valid && sent.running && !want.running && !(want.resumed && !sent.resumed)) begin
      result.desc   = want.desc;
      result.cursor = want.cursor;
    end
    return result;
  endfunction

  // outputs hold while stalled, so they are compared every cycle
  always @(negedge clk) begin
    if (rst_n && id_3 >= 0) begin
      if (visible(slot_out_a, vec_a[id_3], vec_in[id_3]) != vec_a[id_3]) begin
        if (errors < 10) report("stage a", id_3, slot_out_a, vec_a[id_3]);
        errors++;
      end
      if (visible(slot_out_b, vec_b[id_3], vec_in[id_3]) != vec_b[id_3]) begin
        if (errors < 10) report("stage b", id_3, slot_out_b, vec_b[id_3]);
        errors++;
      end
      if (visible(slot_out_c, vec_c[id_3], vec_in[id_3]) != vec_c[id_3]) begin
        if (errors < 10) report("stage c", id_3, slot_out_c, vec_c[id_3]);
        errors++;
      end
      if (visible(slot_out_d, vec_d[id_3], vec_in[id_3]) != vec_d[id_3]) begin
        if (errors < 10) report("stage d", id_3, slot_out_d, vec_d[id_3]);
        errors++;
      end
      if (visible(slot_out_e, vec_e[id_3], vec_in[id_3]) != vec_e[id_3]) begin
        if (errors < 10) report("stage e", id_3, slot_out_e, vec_e[id_3]);
        errors++;
      end
      if (!checked[id_3]) finished++;
      checked[id_3] = 1'b1;
    end
  end

  // stimulus, with random stalls and bubbles
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      // slots inside the stage are lost by a reset
      for (int i = 0; i < MAX_VECTORS; i++) begin
        if ((i == id_1 || i == id_2 || i == id_3) && !checked[i] && !dropped[i]) begin
          dropped[i] = 1'b1;
          finished++;
        end
      end
      id_1 <= -1;
      id_2 <= -1;
      id_3 <= -1;
      advance <= 1'b1;
    end else begin
      // the mode bit changes only once the stage has drained, as it does in the block
      if (advance) begin
        id_1 <= id_in;
        id_2 <= id_1;
        id_3 <= id_2;
        if (next_vector < vectors && ($urandom % 8) != 0 && vec_mode[next_vector] == mode_in) begin
          id_in <= next_vector;
          slot_in <= vec_in[next_vector];
          next_vector <= next_vector + 1;
        end else begin
          id_in   <= -1;
          slot_in <= '0;
          if (next_vector < vectors && id_in < 0 && id_1 < 0) begin
            mode_in <= vec_mode[next_vector];
          end
        end
      end
      advance <= ($urandom % 4) != 0;
      if (!advance) stalls <= stalls + 1;
    end
  end

  initial begin
    int handle;
    int slot_bits;
    int table_bits;
    int hash_bits;
    int fields;
    int missing;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(SEED + seed - 1));
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/parse_stage/vectors";
    handle = $fopen({vector_dir, "/count.txt"}, "r");
    if (handle == 0) begin
      $display("TEST parse_stage FAIL no vectors in %s", vector_dir);
      $fatal(1);
    end
    fields = $fscanf(handle, "%d %d %d %d", vectors, slot_bits, table_bits, hash_bits);
    $fclose(handle);
    if (fields != 4 || slot_bits != $bits(
            slot_t
        ) || table_bits != $bits(
            tb_table_t
        ) || hash_bits != $bits(
            hash_prof
        ) || vectors > MAX_VECTORS) begin
      $display("TEST parse_stage FAIL vector layout %0d/%0d %0d/%0d %0d/%0d", slot_bits,
               $bits(slot_t), table_bits, $bits(tb_table_t), hash_bits, $bits(hash_prof));
      $fatal(1);
    end
    $readmemh({vector_dir, "/slot_in.hex"}, vec_in, 0, vectors - 1);
    $readmemh({vector_dir, "/expect_a.hex"}, vec_a, 0, vectors - 1);
    $readmemh({vector_dir, "/expect_b.hex"}, vec_b, 0, vectors - 1);
    $readmemh({vector_dir, "/expect_c.hex"}, vec_c, 0, vectors - 1);
    $readmemh({vector_dir, "/expect_d.hex"}, vec_d, 0, vectors - 1);
    $readmemh({vector_dir, "/expect_e.hex"}, vec_e, 0, vectors - 1);
    $readmemh({vector_dir, "/mode.hex"}, vec_mode, 0, vectors - 1);
    $readmemh({vector_dir, "/flags.hex"}, vec_flag, 0, vectors - 1);
    $readmemh({vector_dir, "/tlvs.hex"}, vec_tlv, 0, vectors - 1);
    $readmemh({vector_dir, "/hashes.hex"}, vec_hash, 0, vectors - 1);
    $readmemh({vector_dir, "/table.hex"}, vec_table, 0, vectors - 1);
    for (int i = 0; i < MAX_VECTORS; i++) begin
      checked[i] = 1'b0;
      dropped[i] = 1'b0;
    end

    errors = 0;
    cycles = 0;
    stalls = 0;
    finished = 0;
    resets = 0;
    next_vector = 0;
    // the trackers start empty, or the first reset would count vector 0 as lost
    id_in = -1;
    id_1 = -1;
    id_2 = -1;
    id_3 = -1;
    slot_in = '0;
    mode_in = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // watchdog, with one reset in mid-traffic
    while (finished < vectors && cycles < 16 * vectors + 1000) begin
      @(posedge clk);
      if (resets == 0 && next_vector > vectors / 2) begin
        rst_n <= 1'b0;
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
        resets++;
      end
    end
    repeat (2) @(posedge clk);

    missing = 0;
    for (int i = 0; i < vectors; i++) begin
      if (!checked[i] && !dropped[i]) missing++;
    end
    if (errors != 0) begin
      $display("TEST parse_stage FAIL %0d mismatches", errors);
      $fatal(1);
    end else if (missing != 0) begin
      $display("TEST parse_stage FAIL %0d vectors never left the stage", missing);
      $fatal(1);
    end
    $display("%0d vectors, %0d cycles, %0d stalled, %0d lost to reset", vectors, cycles, stalls,
             vectors - checked.sum() with (int'(item)));
    $display("TEST parse_stage PASS");
    $finish;
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST parse_stage FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
