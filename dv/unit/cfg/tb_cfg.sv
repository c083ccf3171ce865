module tb_cfg;
  import rpe_pkg::*;

  // register map and images as the interface document gives them
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAMS = 12'h004;
  localparam logic [11:0] A_VERSION = 12'h008;
  localparam logic [11:0] A_CAPS = 12'h00c;
  localparam logic [11:0] A_EPOCH = 12'h010;
  localparam logic [11:0] A_COMMIT = 12'h014;
  localparam logic [11:0] A_PASS_CTRL = 12'h018;
  localparam logic [11:0] A_PASS_STATUS = 12'h01c;
  localparam logic [11:0] A_TBL_CMD = 12'h020;
  localparam logic [11:0] A_TBL_TAG = 12'h024;
  localparam logic [11:0] A_TBL_DATA = 12'h040;
  localparam logic [11:0] A_PAR_STATUS = 12'h080;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h084;
  localparam logic [11:0] A_RX_DROPPED = 12'h0a0;
  localparam logic [11:0] A_RX_TRUNCATED = 12'h0a4;
  localparam logic [11:0] A_RX_STRAY = 12'h0a8;
  localparam logic [11:0] A_PKT_IN = 12'h480;

  localparam logic [31:0] ID_EXPECTED = 32'h5250_4531;
  localparam logic [31:0] VERSION_EXPECTED = 32'h0001_0005;
  // segments per beat in 7:0, head lanes in 11:8, second-pass lanes in 15:12
`ifdef RPE_CONFIG_800G
  localparam logic [31:0] CAPS_EXPECTED = 32'h0000_2404;
`else
  localparam logic [31:0] CAPS_EXPECTED = 32'h0000_1202;
`endif
  localparam logic [31:0] PARAMS_EXPECTED = {8'd52, 8'd32, 4'd12, 4'd8, 8'd64};
  localparam logic [7:0] PASS_LATENCY_EXPECTED = 8'd90;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  localparam int C_READ = 1;
  localparam int C_WRITE = 2;
  localparam int C_WRITE_BAD = 3;
  localparam int C_SET_IDLE = 4;
  localparam int C_CLEAR_IDLE = 5;

  localparam int T_MATCH = 0;
  localparam int T_ROOT = 1;
  localparam int T_FLAG = 2;
  localparam int T_TLV = 3;
  localparam int T_HASH = 4;
  localparam int TABLES = 5;

  localparam int IMAGE_BITS[TABLES] = '{395, 373, 310, 490, 372};
  localparam int TABLE_SIZE[TABLES] = '{32, 8, 8, 4, 8};

  // descriptor at the bottom of match and root images: validator in bits 318:316, csum_kind in
  // bits 311:308 and min_len in bits 298:291, with the smallest min_len that a write accepts for
  // each validator
  localparam int VALIDATOR_LSB = 316;
  localparam int CSUM_KIND_LSB = 308;
  localparam int MIN_LEN_LSB = 291;
  localparam int VALIDATOR_MIN_LEN[8] = '{0, 4, 40, 13, 6, 2, 8, 1};

  // the ip validators and the checksum kind that each one needs
  localparam int V_IPV4 = 1;
  localparam int V_IPV6 = 2;
  localparam int K_NONE = 0;
  localparam int K_IPV4 = 1;
  localparam int K_IPV6 = 2;
  localparam int KINDS = 16;

  // hash profile fields, 13 bits each from bit 0, and their limits
  localparam int HASH_FIELD_BITS = 13;
  localparam int HASH_FIELD_COUNT = 4;
  localparam int HASH_INPUT_LIMIT = 36;
  localparam int AREA_LIMIT = 4;
  localparam int AREA_SIZE = 32;
  localparam int TABLE_STAGES = 12;

  // packet latency used for departures in the drain tests
  localparam int FLIGHT = 49;

  localparam logic [31:0] RX_DROPPED_VALUE = 32'h0102_0304;
  localparam logic [31:0] RX_TRUNCATED_VALUE = 32'ha5a5_0001;
  localparam logic [31:0] RX_STRAY_VALUE = 32'hffff_fffe;

  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // cycle count, the cycle after posedge n is cycle n
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic        awvalid = 1'b0;
  logic        awready;
  logic [11:0] awaddr = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [31:0] wdata = '0;
  logic [ 3:0] wstrb = 4'hf;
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

  // second pass mode
  logic        datapath_empty = 1'b1;
  logic        pass_enable;
  logic        pass_clear;
  int          pass_clears = 0;

  always @(posedge clk) begin
    if (rst_n && pass_clear) pass_clears++;
  end

  rpe_tbl_if tbl_if ();
  rpe_prof_if prof_if ();
  rpe_epoch_if epoch_if ();
  rpe_report_if report_if[LANES] ();

  for (genvar s = 0; s < LANES; s++) begin : g_report
    assign report_if[s].report = '0;
  end

  rpe_cfg u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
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
      .rx_dropped    (RX_DROPPED_VALUE),
      .rx_truncated  (RX_TRUNCATED_VALUE),
      .rx_stray      (RX_STRAY_VALUE),
      .datapath_empty(datapath_empty),
      .pass_enable   (pass_enable),
      .pass_clear    (pass_clear)
  );

  // behavioural match storage in place of the bank
  match_store_t bank[TABLE_STAGES][32];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < TABLE_STAGES; s++) begin
        for (int i = 0; i < 32; i++) begin
          bank[s][i] <= '0;
        end
      end
    end else if (tbl_if.wr_en) begin
      bank[tbl_if.wr_stage][tbl_if.wr_index] <= tbl_if.wr_store;
    end
  end

  assign tbl_if.rd_store = (int'(tbl_if.rd_stage) < TABLE_STAGES) ?
      bank[tbl_if.rd_stage][tbl_if.rd_index] : '0;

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

  // epoch model: commits, admissions and departures
  longint commit_cycles      [$];
  int     flight = FLIGHT;
  logic   traffic = 1'b0;
  logic   model_busy = 1'b0;
  logic   model_drain = 1'b0;
  longint drain_commit = 0;
  logic   drain_old = 1'b0;
  int     model_inflight     [2] = '{0, 0};
  longint admit_sum = 0;
  longint admit_log          [longint];
  logic   stamp_log          [longint];

  typedef struct {
    longint due;
    logic   epoch;
  } departure_t;

  departure_t departures[2][$];

  // what the mode write of a cycle meets: packets in flight and the rest of the block
  logic   empty_random = 1'b0;
  int     inflight_log[longint];
  logic   empty_log[longint];

  // busy as the model saw it in each cycle
  logic model_busy_log[longint];

  function automatic logic model_active_at(longint t, int lag);
    logic value = 1'b0;
    foreach (commit_cycles[i]) begin
      if (commit_cycles[i] + lag <= t) value = !value;
    end
    return value;
  endfunction

  // model update at the start of every cycle, before any request is sampled
  logic prev_admit_epoch = 1'b0;
  int   prev_admits = 0;
  int   prev_departs            [2] = '{0, 0};

  initial begin
    epoch_if.admit        = '0;
    epoch_if.admit_epoch  = 1'b0;
    epoch_if.depart       = '0;
    epoch_if.depart_epoch = '0;
    forever begin
      tick();
      if (!rst_n) begin
        model_inflight = '{0, 0};
        model_drain = 1'b0;
        model_busy = 1'b0;
        commit_cycles.delete();
        departures[0].delete();
        departures[1].delete();
        prev_admits = 0;
        prev_departs = '{0, 0};
        epoch_if.admit = '0;
        epoch_if.depart = '0;
        continue;
      end

      // counts as of the start of this cycle
      if (prev_admits != 0) model_inflight[prev_admit_epoch] += prev_admits;
      model_inflight[0] -= prev_departs[0];
      model_inflight[1] -= prev_departs[1];

      // drain of the epoch left by the last commit
      if (model_drain) begin
        if (cycle >= drain_commit + 4 && model_inflight[drain_old] == 0) model_drain = 1'b0;
      end
      model_busy = model_drain;
      if (empty_random) datapath_empty = ($urandom % 3 != 0);
      inflight_log[cycle] = model_inflight[0] + model_inflight[1];
      empty_log[cycle] = datapath_empty;

      // admissions stamped with what the block offers
      if (epoch_if.active !== model_active_at(cycle, 4)) begin
        fail($sformatf("epoch.active %0b in cycle %0d", epoch_if.active, cycle));
      end
      epoch_if.admit_epoch = epoch_if.active;
      epoch_if.admit = traffic ? 2'($urandom_range(0, 3)) : 2'b00;
      stamp_log[cycle] = epoch_if.active;
      prev_admit_epoch = epoch_if.active;
      prev_admits = int'(epoch_if.admit[0]) + int'(epoch_if.admit[1]);
      admit_sum += prev_admits;
      admit_log[cycle] = admit_sum;
      for (int s = 0; s < 2; s++) begin
        if (epoch_if.admit[s]) begin
          departures[s].push_back('{due: cycle + flight, epoch: epoch_if.active});
        end
      end

      // departures in lane order
      prev_departs = '{0, 0};
      for (int s = 0; s < 2; s++) begin
        epoch_if.depart[s] = 1'b0;
        epoch_if.depart_epoch[s] = 1'b0;
        if (departures[s].size() != 0 && departures[s][0].due <= cycle) begin
          departure_t d;
          d = departures[s].pop_front();
          epoch_if.depart[s] = 1'b1;
          epoch_if.depart_epoch[s] = d.epoch;
          prev_departs[d.epoch]++;
        end
      end
    end
  end

  // a commit request seen in its effect cycle
  function automatic logic note_commit(logic [31:0] data);
    if (!data[0]) return 1'b0;
    if (model_busy) return 1'b0;
    commit_cycles.push_back(cycle);
    model_drain = 1'b1;
    drain_commit = cycle;
    drain_old = model_active_at(cycle, 1);
    return 1'b1;
  endfunction

  // AXI4-Lite master
  int b_delay = 0;
  int r_delay = 0;
  longint last_write_cycle;
  longint last_read_cycle;
  longint last_resp_cycle;

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, input int aw_delay = 0, input int w_delay = 0);
    longint aw_cycle = -1;
    longint w_cycle = -1;
    longint effect;
    fork
      begin
        repeat (aw_delay) tick();
        awvalid = 1'b1;
        awaddr  = addr;
        settle();
        while (!awready) begin
          tick();
          settle();
        end
        aw_cycle = cycle;
        tick();
        awvalid = 1'b0;
      end
      begin
        repeat (w_delay) tick();
        wvalid = 1'b1;
        wdata  = data;
        settle();
        while (!wready) begin
          tick();
          settle();
        end
        w_cycle = cycle;
        tick();
        wvalid = 1'b0;
      end
    join
    // the write takes effect when the second half is received
    effect = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    last_write_cycle = effect;
    repeat (b_delay) tick();
    bready = 1'b1;
    settle();
    while (!bvalid) begin
      tick();
      settle();
    end
    resp = bresp;
    last_resp_cycle = cycle;
    if (cycle <= effect) fail($sformatf("write response before its effect at %03x", addr));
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
    last_read_cycle = cycle;
    tick();
    arvalid = 1'b0;
    repeat (r_delay) tick();
    rready = 1'b1;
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

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic [1:0] resp_expected = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_reg(addr, data, resp);
    if (data !== value || resp !== resp_expected) begin
      fail($sformatf(
           "read %03x gave %08x/%0d, expected %08x/%0d", addr, data, resp, value, resp_expected));
    end
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] resp_expected = OKAY);
    logic [1:0] resp;
    write_reg(addr, data, resp);
    if (resp !== resp_expected) begin
      fail($sformatf("write %03x gave %0d, expected %0d", addr, resp, resp_expected));
    end
  endtask

  // commit with the model watching its effect cycle
  task automatic commit_write(input logic [31:0] data, output logic [1:0] resp,
                              output longint effect);
    logic accepted;
    fork
      write_reg(A_COMMIT, data, resp);
      begin
        // the effect cycle is the one both halves are held
        settle();
        while (!(awvalid && awready && wvalid && wready)) begin
          tick();
          settle();
        end
        effect   = cycle;
        accepted = note_commit(data);
      end
    join
    if (resp !== ((data[0] && !accepted) ? SLVERR : OKAY)) begin
      fail($sformatf("commit at %0d gave %0d", effect, resp));
    end
  endtask

  function automatic logic [31:0] cmd_word(int code, int table_id, int stage, int index);
    return {4'(code), 4'(table_id), 4'd0, 4'(stage), 8'd0, 8'(index)};
  endfunction

  task automatic command(input int code, input int table_id, input int stage, input int index,
                         output logic [1:0] resp, output longint effect);
    write_reg(A_TBL_CMD, cmd_word(code, table_id, stage, index), resp);
    effect = last_write_cycle;
  endtask

  task automatic expect_command(input int code, input int table_id, input int stage,
                                input int index, input logic [1:0] resp_expected);
    logic   [1:0] resp;
    longint       effect;
    command(code, table_id, stage, index, resp, effect);
    if (resp !== resp_expected) begin
      fail($sformatf(
           "command %0d table %0d stage %0d index %0d gave %0d, expected %0d",
           code,
           table_id,
           stage,
           index,
           resp,
           resp_expected
           ));
    end
  endtask

  task automatic load_staging(input logic [511:0] image);
    for (int w = 0; w < 16; w++) begin
      expect_write(A_TBL_DATA + 12'(4 * w), image[32*w+:32]);
    end
  endtask

  task automatic read_staging(output logic [511:0] image);
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int w = 0; w < 16; w++) begin
      read_reg(A_TBL_DATA + 12'(4 * w), data, resp);
      if (resp !== OKAY) fail("staging read refused");
      image[32*w+:32] = data;
    end
  endtask

  function automatic logic [511:0] random_image();
    logic [511:0] image;
    for (int w = 0; w < 16; w++) image[32*w+:32] = $urandom();
    return image;
  endfunction

  function automatic logic [511:0] mask_image(logic [511:0] image, int table_id);
    logic [511:0] mask = '0;
    for (int b = 0; b < IMAGE_BITS[table_id]; b++) mask[b] = 1'b1;
    return image & mask;
  endfunction

  // field f: enable, area, offset, len_m1 from its top bit down
  function automatic logic [12:0] hash_field(logic enable, int area, int offset, int len);
    return {enable, 3'(area), 5'(offset), 4'(len - 1)};
  endfunction

  function automatic logic hash_breaks_limit(logic [511:0] image);
    int total = 0;
    logic bad = 1'b0;
    for (int f = 0; f < HASH_FIELD_COUNT; f++) begin
      logic [12:0] field = image[HASH_FIELD_BITS*f+:HASH_FIELD_BITS];
      int area = int'(field[11:9]);
      int offset = int'(field[8:4]);
      int len = int'(field[3:0]) + 1;
      if (field[12]) begin
        total += len;
        if (area > AREA_LIMIT || offset + len > AREA_SIZE) bad = 1'b1;
      end
    end
    return bad || total > HASH_INPUT_LIMIT;
  endfunction

  function automatic logic validator_short(logic [511:0] image);
    int validator = int'(image[VALIDATOR_LSB+:3]);
    return int'(image[MIN_LEN_LSB+:8]) < VALIDATOR_MIN_LEN[validator];
  endfunction

  function automatic logic validator_unopened(logic [511:0] image);
    int validator = int'(image[VALIDATOR_LSB+:3]);
    int kind = int'(image[CSUM_KIND_LSB+:4]);
    return (validator == V_IPV4 && kind != K_IPV4) || (validator == V_IPV6 && kind != K_IPV6);
  endfunction

  function automatic logic [511:0] with_kind(logic [511:0] image, int kind);
    image[CSUM_KIND_LSB+:4] = 4'(kind);
    return image;
  endfunction

  // an ip validator gets its own checksum kind, other kinds are left as they are
  function automatic logic [511:0] own_kind(logic [511:0] image);
    int validator = int'(image[VALIDATOR_LSB+:3]);
    if (validator == V_IPV4) return with_kind(image, K_IPV4);
    if (validator == V_IPV6) return with_kind(image, K_IPV6);
    return image;
  endfunction

  function automatic logic [511:0] with_descriptor(logic [511:0] image, int validator,
                                                   int min_len);
    image[VALIDATOR_LSB+:3] = 3'(validator);
    image[MIN_LEN_LSB+:8]   = 8'(min_len);
    return own_kind(image);
  endfunction

  // random image whose descriptor keeps the checksum kind rule, so that only the other
  // conditions decide a write of it
  function automatic logic [511:0] kind_image();
    return own_kind(random_image());
  endfunction

  // random key and fields that keep every limit, with disabled fields left random
  function automatic logic [511:0] legal_hash_image();
    logic [511:0] image;
    int total = 0;
    for (int w = 0; w < 16; w++) image[32*w+:32] = $urandom();
    for (int f = 0; f < HASH_FIELD_COUNT; f++) begin
      int len = $urandom_range(1, 16);
      if ($urandom_range(0, 4) != 0 && total + len <= HASH_INPUT_LIMIT) begin
        image[HASH_FIELD_BITS*f+:HASH_FIELD_BITS] =
            hash_field(1'b1, $urandom_range(0, AREA_LIMIT), $urandom_range(0, AREA_SIZE - len), len);
        total += len;
      end else begin
        image[HASH_FIELD_BITS*f+HASH_FIELD_BITS-1] = 1'b0;
      end
    end
    return image;
  endfunction

  function automatic logic [511:0] image_for(int table_id);
    return (table_id == T_HASH) ? legal_hash_image() : kind_image();
  endfunction

  // table model, image and tag of every entry
  logic [511:0] model_image[int];
  logic [  4:0] model_tag  [int];

  function automatic int key(int table_id, int stage, int index);
    return (table_id * 16 + ((table_id == T_MATCH) ? stage : 0)) * 256 + index;
  endfunction

  function automatic logic [511:0] image_of(int table_id, int stage, int index);
    int k = key(table_id, stage, index);
    return model_image.exists(k) ? model_image[k] : '0;
  endfunction

  function automatic logic [4:0] tag_of(int table_id, int stage, int index);
    int k = key(table_id, stage, index);
    return model_tag.exists(k) ? model_tag[k] : '0;
  endfunction

  function automatic void model_reset();
    model_image.delete();
    model_tag.delete();
  endfunction

  // the model applies a command the way the specification describes it
  function automatic logic [1:0] model_command(int code, int table_id, int stage, int index,
                                               logic [511:0] staging, logic active, logic busy);
    int k;
    logic [4:0] tag;
    logic idle = !active;
    if (code < C_READ || code > C_CLEAR_IDLE) return SLVERR;
    if (table_id > T_HASH) return SLVERR;
    if (table_id == T_MATCH && stage >= TABLE_STAGES) return SLVERR;
    if (index >= TABLE_SIZE[table_id]) return SLVERR;
    if (table_id == T_HASH && (code == C_WRITE || code == C_WRITE_BAD) && hash_breaks_limit(staging))
      return SLVERR;
    if ((table_id == T_MATCH || table_id == T_ROOT) && (code == C_WRITE || code == C_WRITE_BAD) &&
        (validator_short(staging) || validator_unopened(staging)))
      return SLVERR;
    if (code != C_READ && busy) return SLVERR;
    k   = key(table_id, stage, index);
    tag = tag_of(table_id, stage, index);
    case (code)
      C_WRITE, C_WRITE_BAD: begin
        if (tag[active] || tag[2+active]) return SLVERR;
        model_image[k] = mask_image(staging, table_id);
        tag[4] = (^model_image[k]) ^ (code == C_WRITE_BAD);
        model_tag[k] = tag;
      end
      C_SET_IDLE: begin
        tag[idle] = 1'b1;
        tag[2+idle] = 1'b1;
        model_tag[k] = tag;
      end
      C_CLEAR_IDLE: begin
        tag[idle] = 1'b0;
        tag[2+idle] = 1'b0;
        model_tag[k] = tag;
      end
      default: ;
    endcase
    return OKAY;
  endfunction

  // staging and tag model for READ
  logic [511:0] model_staging = '0;
  logic [  4:0] model_tbl_tag = '0;

  task automatic run_command(input int code, input int table_id, input int stage, input int index);
    logic [1:0] resp;
    logic [1:0] expected;
    longint effect;
    command(code, table_id, stage, index, resp, effect);
    expected = model_command(
        code,
        table_id,
        stage,
        index,
        model_staging,
        model_active_at(
            effect, 1
        ),
        model_busy_log[effect]
    );
    if (expected == OKAY && code == C_READ) begin
      model_staging = image_of(table_id, stage, index);
      model_tbl_tag = tag_of(table_id, stage, index);
    end
    if (resp !== expected) begin
      fail($sformatf(
           "command %0d table %0d stage %0d index %0d gave %0d, model %0d at %0d",
           code,
           table_id,
           stage,
           index,
           resp,
           expected,
           effect
           ));
    end
  endtask

  always @(posedge clk) begin
    #2;
    model_busy_log[cycle] = model_busy;
  end

  // entry contents seen by the walk
  function automatic logic [511:0] walk_image(int table_id, int stage, int index);
    case (table_id)
      T_MATCH: return 512'(bank[stage][index].entry);
      T_ROOT:  return 512'(prof_if.root[index].entry);
      T_FLAG:  return 512'(prof_if.flag[index].entry);
      T_TLV:   return 512'(prof_if.tlv[index].entry);
      default: return 512'(prof_if.hash[index].entry);
    endcase
  endfunction

  function automatic logic [4:0] walk_tag(int table_id, int stage, int index);
    entry_tag_t tag;
    case (table_id)
      T_MATCH: tag = bank[stage][index].tag;
      T_ROOT:  tag = prof_if.root[index].tag;
      T_FLAG:  tag = prof_if.flag[index].tag;
      T_TLV:   tag = prof_if.tlv[index].tag;
      default: tag = prof_if.hash[index].tag;
    endcase
    return {tag.parity, tag.member_check, tag.member};
  endfunction

  task automatic check_entry(int table_id, int stage, int index);
    logic [511:0] seen = walk_image(table_id, stage, index);
    logic [  4:0] seen_tag = walk_tag(table_id, stage, index);
    if (seen !== image_of(table_id, stage, index)) begin
      fail($sformatf(
           "entry table %0d stage %0d index %0d holds the wrong image", table_id, stage, index));
    end
    if (seen_tag !== tag_of(table_id, stage, index)) begin
      fail($sformatf(
           "entry table %0d stage %0d index %0d tag %05b, model %05b",
           table_id,
           stage,
           index,
           seen_tag,
           tag_of(
               table_id, stage, index
           )
           ));
    end
  endtask

  task automatic check_staging();
    logic [511:0] image;
    read_staging(image);
    if (image !== model_staging) fail("staging image differs from the model");
    expect_read(A_TBL_TAG, {27'd0, model_tbl_tag});
  endtask

  task automatic set_staging(input logic [511:0] image);
    load_staging(image);
    model_staging = image;
  endtask

  // reset with the ports watched
  task automatic apply_reset(int cycles);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    traffic = 1'b0;
    rst_n   = 1'b0;
    tick();
    repeat (cycles) begin
      tick();
      settle();
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail("ready, valid or irq high in reset");
      end
    end
    rst_n = 1'b1;
    model_reset();
    model_staging = '0;
    model_tbl_tag = '0;
    // rst_n is sampled high at the end of this cycle
    tick();
  endtask

  // wait until the model's drain is over
  task automatic wait_drain();
    while (model_busy) tick();
  endtask

  // individual checks
  task automatic test_reset_and_first_access();
    logic [31:0] data;
    logic [ 1:0] resp;
    // read in the first cycle after reset
    apply_reset(3);
    arvalid = 1'b1;
    araddr  = A_ID;
    settle();
    if (!arready) fail("read not accepted in the first cycle after reset");
    read_reg(A_ID, data, resp);
    if (data !== ID_EXPECTED || resp !== OKAY) fail("first read after reset");

    // write in the first cycle after reset, address and data together
    apply_reset(2);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = A_IRQ_ENABLE;
    wdata   = 32'h1;
    settle();
    if (!awready || !wready) fail("write not accepted in the first cycle after reset");
    write_reg(A_IRQ_ENABLE, 32'h1, resp);
    if (resp !== OKAY) fail("first write after reset");
    expect_read(A_IRQ_ENABLE, 32'h1);
    apply_reset(2);
    expect_read(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_registers();
    logic [31:0] value;
    logic [11:0] unmapped[12] = '{
        12'h030,
        12'h02c,
        12'h038,
        12'h028,
        12'h03c,
        12'h08c,
        12'h090,
        12'h09c,
        12'h0ac,
        12'h100,
        12'h404,
        12'hffc
    };
    expect_read(A_ID, ID_EXPECTED);
    expect_read(A_PARAMS, PARAMS_EXPECTED);
    expect_read(A_VERSION, VERSION_EXPECTED);
    expect_read(A_CAPS, CAPS_EXPECTED);
    expect_read(A_EPOCH, 32'h0);
    expect_read(A_COMMIT, 32'h0);
    expect_read(A_TBL_CMD, 32'h0);
    expect_read(A_TBL_TAG, 32'h0);
    expect_read(A_PAR_STATUS, 32'h0);
    expect_read(A_IRQ_ENABLE, 32'h0);
    expect_read(12'h088, 32'h0);
    expect_read(A_RX_DROPPED, RX_DROPPED_VALUE);
    expect_read(A_RX_TRUNCATED, RX_TRUNCATED_VALUE);
    expect_read(A_RX_STRAY, RX_STRAY_VALUE);
    for (int w = 0; w < 16; w++) expect_read(A_TBL_DATA + 12'(4 * w), 32'h0);

    // unmapped reads
    foreach (unmapped[i]) begin
      expect_read(unmapped[i], 32'h0, SLVERR);
      expect_write(unmapped[i], 32'hffff_ffff, SLVERR);
    end

    // read-only registers ignore writes
    expect_write(A_ID, 32'h0, SLVERR);
    expect_write(A_PARAMS, 32'h0, SLVERR);
    expect_write(A_VERSION, 32'h0, SLVERR);
    expect_write(A_CAPS, 32'hffff_ffff, SLVERR);
    expect_write(A_EPOCH, 32'h1, SLVERR);
    expect_write(A_TBL_TAG, 32'h1f, SLVERR);
    expect_write(A_RX_DROPPED, 32'h0, SLVERR);
    expect_write(A_RX_TRUNCATED, 32'h0, SLVERR);
    expect_write(A_RX_STRAY, 32'h0, SLVERR);
    expect_read(A_ID, ID_EXPECTED);
    expect_read(A_VERSION, VERSION_EXPECTED);
    expect_read(A_CAPS, CAPS_EXPECTED);
    expect_read(A_EPOCH, 32'h0);
    expect_read(A_TBL_TAG, 32'h0);
    expect_read(A_RX_DROPPED, RX_DROPPED_VALUE);

    // read-write registers
    for (int w = 0; w < 16; w++) begin
      value = $urandom();
      expect_write(A_TBL_DATA + 12'(4 * w), value);
      expect_read(A_TBL_DATA + 12'(4 * w), value);
      model_staging[32*w+:32] = value;
    end
    expect_write(A_IRQ_ENABLE, 32'hffff_ffff);
    expect_read(A_IRQ_ENABLE, 32'h1);
    if (irq) fail("irq without a parity error");
    expect_write(A_PAR_STATUS, 32'hffff_ffff);
    expect_read(A_PAR_STATUS, 32'h0);
    expect_write(12'h088, 32'hffff_ffff);
    expect_read(12'h088, 32'h0);
    expect_write(A_IRQ_ENABLE, 32'h0);
    expect_read(A_IRQ_ENABLE, 32'h0);

    // writing 0 to COMMIT is not a commit
    expect_write(A_COMMIT, 32'h0);
    expect_read(A_EPOCH, 32'h0);
    expect_write(A_TBL_CMD, 32'h0, SLVERR);
  endtask

  // address and data in either order, responses held back
  task automatic test_pass_mode();
    logic [1:0] resp;
    logic       model_pass;
    logic       bit_value;
    logic       accept;
    int         clears;
    int         refused;
    int         refused_epoch_1;
    longint     effect;

    // after reset: off and empty, L2 in bits 15:8
    expect_read(A_PASS_CTRL, 32'h0);
    expect_read(A_PASS_STATUS, {16'd0, PASS_LATENCY_EXPECTED, 8'h01});
    expect_write(A_PASS_STATUS, 32'h1, SLVERR);
    if (pass_enable !== 1'b0) fail("second pass on after reset");

    // accepted writes, one clear each, the same value included
    for (int i = 0; i < 3; i++) begin
      clears = pass_clears;
      bit_value = (i != 2);
      expect_write(A_PASS_CTRL, {31'h7fff_ffff, bit_value});
      tick();
      tick();
      if (pass_clears != clears + 1) fail($sformatf("mode write %0d made %0d clears", i, pass_clears - clears));
      if (pass_enable !== bit_value) fail("mode not taken");
      expect_read(A_PASS_CTRL, {31'd0, bit_value});
    end

    // refused while the datapath holds a beat or a packet
    datapath_empty = 1'b0;
    expect_read(A_PASS_STATUS, {16'd0, PASS_LATENCY_EXPECTED, 8'h00});
    clears = pass_clears;
    expect_write(A_PASS_CTRL, 32'h1, SLVERR);
    tick();
    tick();
    if (pass_clears != clears || pass_enable !== 1'b0) fail("refused mode write took effect");
    datapath_empty = 1'b1;

    // random writes against admissions in flight and a random datapath
    model_pass = 1'b0;
    refused = 0;
    traffic = 1'b1;
    empty_random = 1'b1;
    tick();
    refused_epoch_1 = 0;
    for (int i = 0; i < 120; i++) begin
      // the second half meets packets of epoch 1
      if (i == 60) begin
        traffic = 1'b0;
        wait_drain();
        commit_write(32'h1, resp, effect);
        if (resp !== OKAY) fail("commit before the epoch 1 writes refused");
        repeat (6) tick();
        wait_drain();
      end
      traffic = ($urandom % 4 == 0);
      clears = pass_clears;
      bit_value = 1'($urandom);
      write_reg(A_PASS_CTRL, {31'd0, bit_value}, resp);
      accept = (inflight_log[last_write_cycle] == 0) && empty_log[last_write_cycle];
      if (resp !== (accept ? OKAY : SLVERR)) begin
        fail($sformatf("mode write in cycle %0d gave %0d with %0d in flight", last_write_cycle,
                       resp, inflight_log[last_write_cycle]));
      end
      if (accept) model_pass = bit_value;
      else refused++;
      if (!accept && i >= 60 && inflight_log[last_write_cycle] != 0) refused_epoch_1++;
      tick();
      tick();
      if (pass_clears != clears + int'(accept)) fail("clear pulses do not follow the accepted writes");
      if (pass_enable !== model_pass) fail("mode differs from the accepted writes");
      repeat ($urandom % 30) tick();
    end
    traffic = 1'b0;
    empty_random = 1'b0;
    datapath_empty = 1'b1;
    repeat (FLIGHT + 4) tick();
    expect_write(A_PASS_CTRL, 32'h0);
    if (refused == 0 || refused == 120) fail("mode writes not mixed between accepted and refused");
    if (refused_epoch_1 == 0) fail("no mode write refused for packets of epoch 1 alone");

    // back to epoch 0 for the checks that follow
    wait_drain();
    commit_write(32'h1, resp, effect);
    if (resp !== OKAY) fail("commit back to epoch 0 refused");
    repeat (6) tick();
    wait_drain();
  endtask

  task automatic test_write_orders();
    logic [ 1:0] resp;
    logic [31:0] data;
    for (int order = 0; order < 6; order++) begin
      int aw_delay = (order == 1) ? 3 : (order == 3) ? 1 : 0;
      int w_delay = (order == 2) ? 4 : (order == 4) ? 1 : 0;
      logic [31:0] value = $urandom();
      b_delay = order % 3;
      r_delay = (order + 1) % 3;
      write_reg(A_TBL_DATA + 12'(4 * order), value, resp, aw_delay, w_delay);
      if (resp !== OKAY) fail("ordered write refused");
      expect_read(A_TBL_DATA + 12'(4 * order), value);
      model_staging[32*order+:32] = value;
      write_reg(12'h0fc, value, resp, aw_delay, w_delay);
      if (resp !== SLVERR) fail("ordered unmapped write accepted");
    end
    b_delay = 0;
    r_delay = 0;

    // the effect cycle is the one both halves are held: a read accepted then sees the old value
    for (int gap = 0; gap < 3; gap++) begin
      logic [31:0] earlier = model_staging[32*5+:32];
      logic [31:0] later = ~earlier;
      longint read_at;
      fork
        write_reg(A_TBL_DATA + 12'd20, later, resp, 0, gap);
        begin
          repeat (gap) tick();
          read_reg(A_TBL_DATA + 12'd20, data, resp);
          read_at = last_read_cycle;
        end
      join
      if (read_at != last_write_cycle) fail("read and write not in one cycle");
      if (data !== earlier) fail($sformatf("read beside a write returned %08x", data));
      expect_read(A_TBL_DATA + 12'd20, later);
      model_staging[32*5+:32] = later;
    end
  endtask

  // every image width through WRITE, READ and the walk's view
  task automatic test_tables();
    int bad_codes[4] = '{0, 6, 7, 15};
    int picks[TABLES][3] = '{'{0, 17, 31}, '{0, 3, 7}, '{0, 5, 7}, '{0, 2, 3}, '{0, 4, 7}};
    for (int t = 0; t < TABLES; t++) begin
      for (int p = 0; p < 3; p++) begin
        int index = picks[t][p];
        int stage = (t == T_MATCH) ? (p * 5 + 1) % TABLE_STAGES : 9;
        set_staging(image_for(t));
        run_command((p == 2) ? C_WRITE_BAD : C_WRITE, t, stage, index);
        check_entry(t, stage, index);
        set_staging('0);
        run_command(C_READ, t, stage, index);
        check_staging();
        run_command(C_SET_IDLE, t, stage, index);
        check_entry(t, stage, index);
        run_command(C_READ, t, stage, index);
        check_staging();
        // membership is kept by a later write
        set_staging(image_for(t));
        run_command(C_WRITE, t, stage, index);
        check_entry(t, stage, index);
        run_command(C_CLEAR_IDLE, t, stage, index);
        check_entry(t, stage, index);
        run_command(C_READ, t, stage, index);
        check_staging();
      end
    end

    // field placement against the image tables
    begin
      // a min_len of 255 satisfies every validator
      logic [511:0] image = kind_image();
      image[298:291] = 8'hff;
      set_staging(image);
      run_command(C_WRITE, T_ROOT, 0, 6);
      if (prof_if.root[6].entry.port_set !== image[372:357]) fail("root port_set placement");
      if (prof_if.root[6].entry.header_limit !== image[356:353]) fail("root header_limit");
      if (prof_if.root[6].entry.root.validator !== image[318:316]) fail("root validator placement");
      if (prof_if.root[6].entry.root.min_len !== image[298:291]) fail("root min_len placement");
      if (prof_if.root[6].entry.root.node_id !== image[307:302]) fail("root node_id placement");
      if (prof_if.root[6].entry.root.hash_enable !== image[315]) fail("root hash_enable placement");
      if (prof_if.root[6].entry.root.hash_prof !== image[314:312]) fail("root hash_prof placement");
      if (prof_if.root[6].entry.root.rule[0].arg !== image[15:0]) fail("rule 0 arg placement");
      run_command(C_WRITE, T_FLAG, 0, 6);
      if (prof_if.flag[6].entry.word_off !== image[309:304]) fail("flag word_off placement");
      if (prof_if.flag[6].entry.flag[7].enable !== image[38*7+37]) fail("flag 7 enable");
      run_command(C_WRITE, T_TLV, 0, 1);
      if (prof_if.tlv[1].entry.pad1_enable !== image[489]) fail("tlv pad1_enable placement");
      if (prof_if.tlv[1].entry.min_tlv !== image[439:437]) fail("tlv min_tlv placement");
      if (prof_if.tlv[1].entry.types[15].tlv_type !== image[27*15+25-:8]) fail("tlv type 15");
      run_command(C_WRITE, T_MATCH, 11, 31);
      if (bank[11][31].entry.node_value !== image[394:389]) fail("match node_value placement");
      if (bank[11][31].entry.key_mask !== image[350:319]) fail("match key_mask placement");
      if (bank[11][31].entry.action.validator !== image[318:316]) fail("action validator placement");
      if (bank[11][31].entry.action.hash_enable !== image[315]) fail("action hash_enable placement");
      image = legal_hash_image();
      set_staging(image);
      run_command(C_WRITE, T_HASH, 0, 3);
      if (prof_if.hash[3].entry.key[319-:8] !== image[371:364]) fail("hash key byte 0 placement");
      if (prof_if.hash[3].entry.key[7:0] !== image[59:52]) fail("hash key byte 39 placement");
      if (prof_if.hash[3].entry.field[3].enable !== image[51]) fail("hash field 3 enable");
      if (prof_if.hash[3].entry.field[1].area !== image[24:22]) fail("hash field 1 area");
      if (prof_if.hash[3].entry.field[2].offset !== image[34:30]) fail("hash field 2 offset");
      if (prof_if.hash[3].entry.field[0].len_m1 !== image[3:0]) fail("hash field 0 len_m1");
    end

    // out-of-range fields
    set_staging(kind_image());
    foreach (bad_codes[i]) run_command(bad_codes[i], T_ROOT, 0, 1);
    run_command(C_WRITE, 5, 0, 0);
    run_command(C_WRITE, 15, 0, 0);
    run_command(C_READ, 5, 0, 0);
    run_command(C_READ, T_HASH, 0, 8);
    run_command(C_SET_IDLE, T_HASH, 0, 8);
    run_command(C_WRITE, T_HASH, 0, 255);
    run_command(C_WRITE, T_MATCH, 12, 0);
    run_command(C_READ, T_MATCH, 15, 0);
    run_command(C_WRITE, T_MATCH, 0, 32);
    run_command(C_WRITE, T_MATCH, 0, 255);
    run_command(C_WRITE, T_ROOT, 0, 8);
    run_command(C_WRITE, T_FLAG, 0, 8);
    run_command(C_WRITE, T_TLV, 0, 4);
    run_command(C_SET_IDLE, T_TLV, 0, 4);
    run_command(C_READ, T_TLV, 0, 4);
    // the stage field only counts for the match table
    run_command(C_WRITE, T_ROOT, 15, 2);
    check_entry(T_ROOT, 0, 2);
    // reserved command bits are ignored
    expect_write(A_TBL_CMD, cmd_word(C_READ, T_ROOT, 0, 2) | 32'h00f0_ff00);
    model_staging = image_of(T_ROOT, 0, 2);
    model_tbl_tag = tag_of(T_ROOT, 0, 2);
    check_staging();
    // bits above the image width are not stored
    set_staging('1);
    run_command(C_WRITE, T_FLAG, 0, 3);
    run_command(C_READ, T_FLAG, 0, 3);
    check_staging();
  endtask

  // good bit of every hash profile against the stored entry, checked in every cycle
  logic hash_watch = 1'b1;

  function automatic logic [7:0] hash_good_model();
    logic [7:0] good;
    for (int i = 0; i < 8; i++) begin
      good[i] = ((^prof_if.hash[i].entry) == prof_if.hash[i].tag.parity) &&
          (prof_if.hash[i].tag.member == prof_if.hash[i].tag.member_check);
    end
    return good;
  endfunction

  always @(posedge clk) begin
    #2;
    if (rst_n && hash_watch && prof_if.hash_good !== hash_good_model()) begin
      fail($sformatf("hash_good %08b, stored entries give %08b", prof_if.hash_good,
                     hash_good_model()));
    end
  end

  // one hash profile command with its response cycle, c+1 after a refusal in cycle c
  task automatic hash_command(int code, int index, logic [511:0] image, logic refuse,
                              string what, int response_at = 0);
    logic [1:0] resp;
    longint effect;
    set_staging(image);
    command(code, T_HASH, 0, index, resp, effect);
    void'(model_command(code, T_HASH, 0, index, image, model_active_at(effect, 1),
                        model_busy_log[effect]));
    if (resp !== (refuse ? SLVERR : OKAY)) fail($sformatf("%s: response %0d", what, resp));
    if (response_at == 0) response_at = refuse ? 1 : 3;
    if (last_resp_cycle - effect != longint'(response_at)) begin
      fail($sformatf("%s: response at c+%0d", what, last_resp_cycle - effect));
    end
    check_entry(T_HASH, 0, index);
  endtask

  // image of four fields, each given as enable, area, offset and length
  function automatic logic [511:0] fields_image(int spec[4][4]);
    logic [511:0] image = random_image();
    for (int f = 0; f < 4; f++) begin
      image[HASH_FIELD_BITS*f+:HASH_FIELD_BITS] =
          hash_field(1'(spec[f][0]), spec[f][1], spec[f][2], spec[f][3]);
    end
    return image;
  endfunction

  // hash profile limits, read back, parity and membership
  task automatic test_hash_profiles();
    logic [1:0] resp;
    longint c;
    int cases[14][4][4] = '{
        // 16 + 16 + 4 bytes is the IPv6 five-tuple, one byte more is refused
        '{'{1, 1, 8, 16}, '{1, 1, 16, 16}, '{1, 4, 0, 4}, '{0, 7, 31, 16}},
        '{'{1, 1, 8, 16}, '{1, 1, 16, 16}, '{1, 4, 0, 4}, '{1, 0, 0, 1}},
        '{'{1, 0, 0, 16}, '{1, 0, 16, 16}, '{1, 2, 0, 5}, '{0, 0, 0, 1}},
        // four full fields, two of them disabled
        '{'{1, 0, 0, 16}, '{0, 0, 0, 16}, '{1, 3, 16, 16}, '{0, 0, 16, 16}},
        '{'{1, 0, 0, 16}, '{1, 0, 0, 16}, '{1, 3, 16, 16}, '{1, 0, 16, 16}},
        // area codes 4 to 7
        '{'{0, 0, 0, 1}, '{1, 4, 31, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 1}},
        '{'{0, 0, 0, 1}, '{1, 5, 0, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 1}},
        '{'{0, 0, 0, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 1}, '{1, 7, 0, 4}},
        '{'{1, 6, 0, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 1}},
        // a field ending at byte 32 and one past it
        '{'{0, 0, 0, 1}, '{0, 0, 0, 1}, '{1, 2, 16, 16}, '{0, 0, 0, 1}},
        '{'{0, 0, 0, 1}, '{0, 0, 0, 1}, '{1, 2, 17, 16}, '{0, 0, 0, 1}},
        '{'{1, 1, 31, 2}, '{0, 0, 0, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 1}},
        // no field enabled, every disabled field past its limits
        '{'{0, 7, 31, 16}, '{0, 6, 30, 16}, '{0, 5, 29, 16}, '{0, 7, 28, 16}},
        // a last field ending at byte 33, inside the input limit
        '{'{1, 4, 0, 16}, '{1, 1, 0, 16}, '{1, 0, 31, 1}, '{1, 0, 30, 3}}
    };
    logic refuse[14] = '{0, 1, 1, 0, 1, 0, 1, 1, 1, 0, 1, 1, 0, 1};
    logic [511:0] image;
    logic idle;
    wait_drain();
    b_delay = 0;

    // WRITE and WRITE_BAD against every limit case, nothing stored when refused
    for (int n = 0; n < 14; n++) begin
      int index = n % 8;
      image = fields_image(cases[n]);
      if (hash_breaks_limit(image) !== refuse[n]) fail($sformatf("limit case %0d misdrawn", n));
      hash_command(C_WRITE, index, legal_hash_image(), 1'b0, "legal write");
      hash_command((n % 2) ? C_WRITE_BAD : C_WRITE, index, image, refuse[n],
                   $sformatf("limit case %0d", n));
      // a limit only governs writes
      hash_command(C_SET_IDLE, index, image, 1'b0, "set with a profile past a limit");
      hash_command(C_READ, index, image, 1'b0, "read with a profile past a limit");
      model_staging = image_of(T_HASH, 0, index);
      model_tbl_tag = tag_of(T_HASH, 0, index);
      check_staging();
      hash_command(C_CLEAR_IDLE, index, image, 1'b0, "clear with a profile past a limit");
    end

    // parity: WRITE_BAD clears the good bit with the entry, WRITE sets it again
    for (int i = 0; i < 8; i++) begin
      hash_command(C_WRITE_BAD, i, legal_hash_image(), 1'b0, "bad parity");
      if (prof_if.hash_good[i] !== 1'b0) fail($sformatf("hash profile %0d good after WRITE_BAD", i));
    end
    for (int i = 0; i < 8; i += 2) begin
      hash_command(C_WRITE, i, legal_hash_image(), 1'b0, "good parity");
      hash_command(C_SET_IDLE, i, '0, 1'b0, "member");
      if (prof_if.hash_good[i] !== 1'b1) fail($sformatf("hash profile %0d not good", i));
    end
    for (int i = 1; i < 8; i += 2) begin
      hash_command(C_SET_IDLE, i, '0, 1'b0, "member with bad parity");
      if (prof_if.hash_good[i] !== 1'b0) fail($sformatf("hash profile %0d good", i));
      run_command(C_READ, T_HASH, 0, i);
      check_staging();
    end

    // members of the active epoch refuse writes after a commit, and keep their good bits
    commit_write(32'h1, resp, c);
    wait_drain();
    hash_command(C_WRITE, 2, legal_hash_image(), 1'b1, "write of an active member", 3);
    hash_command(C_WRITE_BAD, 3, legal_hash_image(), 1'b1, "write of an active member", 3);
    hash_command(C_WRITE, 3, fields_image(cases[1]), 1'b1, "limit and active member");
    hash_command(C_SET_IDLE, 3, '0, 1'b0, "idle copy of an active member");
    hash_command(C_CLEAR_IDLE, 3, '0, 1'b0, "idle copy of an active member");
    hash_command(C_CLEAR_IDLE, 2, '0, 1'b0, "idle copy of an active member");
    hash_command(C_READ, 2, '0, 1'b0, "read of an active member");
    model_staging = image_of(T_HASH, 0, 2);
    model_tbl_tag = tag_of(T_HASH, 0, 2);
    check_staging();

    // membership copies that disagree, as a flipped storage bit makes them: the good bit
    // follows one cycle after the flip because it is registered from the next value
    idle = !model_active_at(cycle, 1);
    hash_watch = 1'b0;
    if (idle) force u_dut.u_table.hashes[5].tag.member_check[1] = 1'b1;
    else force u_dut.u_table.hashes[5].tag.member_check[0] = 1'b1;
    tick();
    tick();
    if (prof_if.hash_good[5] !== 1'b0) fail("hash profile 5 good with unequal membership copies");
    if (prof_if.hash_good !== hash_good_model()) fail("hash_good with a flipped copy");
    if (idle) release u_dut.u_table.hashes[5].tag.member_check[1];
    else release u_dut.u_table.hashes[5].tag.member_check[0];
    hash_command(C_SET_IDLE, 5, '0, 1'b0, "copies rewritten");
    hash_watch = 1'b1;
    tick();
    hash_command(C_CLEAR_IDLE, 5, '0, 1'b0, "copies rewritten");
    for (int i = 0; i < 8; i++) check_entry(T_HASH, 0, i);
  endtask

  // one match or root command with its response cycle, c+1 after a refusal in cycle c
  task automatic desc_command(int code, int table_id, int stage, int index, logic [511:0] image,
                              logic refuse, string what);
    logic [1:0] resp;
    longint effect;
    set_staging(image);
    command(code, table_id, stage, index, resp, effect);
    void'(model_command(code, table_id, stage, index, image, model_active_at(effect, 1),
                        model_busy_log[effect]));
    if (resp !== (refuse ? SLVERR : OKAY)) fail($sformatf("%s: response %0d", what, resp));
    if (last_resp_cycle - effect != (refuse ? 1 : 3)) begin
      fail($sformatf("%s: response at c+%0d", what, last_resp_cycle - effect));
    end
    check_entry(table_id, stage, index);
  endtask

  // an entry that neither epoch holds, so that only the command decides its response
  function automatic int free_index(int table_id, int stage, int first);
    for (int n = 0; n < TABLE_SIZE[table_id]; n++) begin
      int index = (first + n) % TABLE_SIZE[table_id];
      logic [4:0] tag = tag_of(table_id, stage, index);
      if (tag[3:0] == '0) return index;
    end
    return -1;
  endfunction

  // every validator at its minimum length and one byte below, in both tables that hold
  // descriptors: the short one is refused and changes neither the entry nor the staging
  task automatic test_validators();
    logic [511:0] image;
    logic [511:0] kept;
    int tables[2] = '{T_MATCH, T_ROOT};
    wait_drain();
    b_delay = 0;
    foreach (tables[n]) begin
      int t = tables[n];
      for (int v = 0; v < 8; v++) begin
        int stage = (t == T_MATCH) ? v + 3 : 0;
        int index = free_index(t, stage, (t == T_MATCH) ? 20 + v : v);
        string name = $sformatf("table %0d validator %0d", t, v);
        if (index < 0) begin
          fail({name, ": no entry outside both epochs"});
          continue;
        end
        kept = with_descriptor(random_image(), v, VALIDATOR_MIN_LEN[v]);
        desc_command((v % 2) ? C_WRITE_BAD : C_WRITE, t, stage, index, kept, 1'b0,
                     {name, " at its minimum"});
        if (walk_image(t, stage, index) !== mask_image(kept, t)) fail({name, " not stored"});
        if (VALIDATOR_MIN_LEN[v] == 0) continue;
        image = with_descriptor(random_image(), v, VALIDATOR_MIN_LEN[v] - 1);
        desc_command(C_WRITE, t, stage, index, image, 1'b1, {name, " one below"});
        if (walk_image(t, stage, index) !== mask_image(kept, t)) fail({name, " entry changed"});
        check_staging();
        desc_command(C_WRITE_BAD, t, stage, index, image, 1'b1, {name, " one below, bad parity"});
        desc_command(C_WRITE, t, stage, index, with_descriptor(image, v, 0), 1'b1,
                     {name, " at zero"});
        // only writes are judged
        desc_command(C_SET_IDLE, t, stage, index, image, 1'b0, {name, " set"});
        desc_command(C_CLEAR_IDLE, t, stage, index, image, 1'b0, {name, " clear"});
        desc_command(C_READ, t, stage, index, image, 1'b0, {name, " read"});
        model_staging = image_of(t, stage, index);
        model_tbl_tag = tag_of(t, stage, index);
        check_staging();
        desc_command(C_WRITE, t, stage, index, with_descriptor(image, v, 255), 1'b0,
                     {name, " at 255"});
      end
    end

    // the same bits mean nothing in the other tables
    image = with_descriptor(random_image(), 2, 0);
    foreach (tables[n]) begin
      int t = (n == 0) ? T_FLAG : T_TLV;
      int index = free_index(t, 0, 1);
      if (index < 0) begin
        fail($sformatf("table %0d: no entry outside both epochs", t));
        continue;
      end
      desc_command(C_WRITE, t, 0, index, image, 1'b0, $sformatf("table %0d with short bits", t));
      if (walk_image(t, 0, index) !== mask_image(image, t)) fail("profile not stored");
    end
  endtask

  // an ip validator with every checksum kind but its own, in both tables that hold descriptors:
  // refused in cycle c like a short min_len, with neither the entry nor the staging changed
  task automatic test_validator_kinds();
    logic [511:0] image;
    logic [511:0] kept;
    int tables[2] = '{T_MATCH, T_ROOT};
    int validators[2] = '{V_IPV4, V_IPV6};
    int kinds[2] = '{K_IPV4, K_IPV6};
    wait_drain();
    b_delay = 0;
    foreach (tables[n]) begin
      int t = tables[n];
      foreach (validators[m]) begin
        int v = validators[m];
        int stage = (t == T_MATCH) ? 7 + m : 0;
        int index = free_index(t, stage, (t == T_MATCH) ? 5 + m : 2 + m);
        string name = $sformatf("table %0d validator %0d", t, v);
        if (index < 0) begin
          fail({name, ": no entry outside both epochs"});
          continue;
        end
        kept = with_kind(with_descriptor(random_image(), v, 255), kinds[m]);
        desc_command(C_WRITE, t, stage, index, kept, 1'b0, {name, " with its own kind"});
        if (walk_image(t, stage, index) !== mask_image(kept, t)) fail({name, " not stored"});

        for (int k = 0; k < KINDS; k++) begin
          string with_k = $sformatf("%s kind %0d", name, k);
          if (k == kinds[m]) continue;
          image = with_kind(with_descriptor(random_image(), v, 255), k);
          desc_command(C_WRITE, t, stage, index, image, 1'b1, with_k);
          if (walk_image(t, stage, index) !== mask_image(kept, t)) fail({with_k, ": entry changed"});
          check_staging();
          desc_command(C_WRITE_BAD, t, stage, index, image, 1'b1, {with_k, ", bad parity"});
          if (walk_image(t, stage, index) !== mask_image(kept, t)) fail({with_k, ": entry changed"});
          check_staging();
        end

        // both conditions at once
        image = with_kind(with_descriptor(random_image(), v, VALIDATOR_MIN_LEN[v] - 1), K_NONE);
        desc_command(C_WRITE, t, stage, index, image, 1'b1, {name, " short and without its kind"});
        if (walk_image(t, stage, index) !== mask_image(kept, t)) fail({name, ": entry changed"});

        // only writes are judged
        image = with_kind(with_descriptor(random_image(), v, 255), K_NONE);
        desc_command(C_SET_IDLE, t, stage, index, image, 1'b0, {name, " set"});
        desc_command(C_CLEAR_IDLE, t, stage, index, image, 1'b0, {name, " clear"});
        desc_command(C_READ, t, stage, index, image, 1'b0, {name, " read"});
        model_staging = image_of(t, stage, index);
        model_tbl_tag = tag_of(t, stage, index);
        check_staging();
        if (model_staging !== mask_image(kept, t)) fail({name, ": read back another image"});

        // own kind at the smallest min_len
        image = with_kind(with_descriptor(random_image(), v, VALIDATOR_MIN_LEN[v]), kinds[m]);
        desc_command(C_WRITE_BAD, t, stage, index, image, 1'b0, {name, " at its minimum"});
        if (walk_image(t, stage, index) !== mask_image(image, t)) fail({name, " not stored"});
      end

      // an ip checksum kind without an ip validator
      foreach (kinds[m]) begin
        int stage = (t == T_MATCH) ? 9 : 0;
        int index = free_index(t, stage, (t == T_MATCH) ? 12 : 4);
        if (index < 0) begin
          fail($sformatf("table %0d: no entry outside both epochs", t));
          continue;
        end
        for (int v = 0; v < 8; v++) begin
          string name = $sformatf("table %0d kind %0d validator %0d", t, kinds[m], v);
          if (v == V_IPV4 || v == V_IPV6) continue;
          image = with_kind(with_descriptor(random_image(), v, 255), kinds[m]);
          desc_command((v % 2) ? C_WRITE_BAD : C_WRITE, t, stage, index, image, 1'b0, name);
          if (walk_image(t, stage, index) !== mask_image(image, t)) fail({name, " not stored"});
        end
      end
    end

    // the same bits mean nothing in the profile tables
    for (int t = T_FLAG; t <= T_TLV; t++) begin
      int index = free_index(t, 0, 2);
      if (index < 0) begin
        fail($sformatf("table %0d: no entry outside both epochs", t));
        continue;
      end
      image = random_image();
      image[VALIDATOR_LSB+:3] = 3'(V_IPV6);
      image = with_kind(image, K_NONE);
      desc_command(C_WRITE, t, 0, index, image, 1'b0, $sformatf("table %0d with ip bits", t));
      if (walk_image(t, 0, index) !== mask_image(image, t)) fail("profile not stored");
    end
  endtask

  // commit reaches admissions exactly four cycles on
  task automatic test_commit_timing();
    logic [1:0] resp;
    longint c;
    logic old_epoch;
    traffic = 1'b1;
    flight  = 20;
    for (int round = 0; round < 3; round++) begin
      wait_drain();
      repeat (round) tick();
      old_epoch = model_active_at(cycle, 1);
      commit_write(32'h1, resp, c);
      if (resp !== OKAY) fail("commit refused");
      repeat (6) tick();
      for (longint t = c; t <= c + 5; t++) begin
        logic want = (t >= c + 4) ? !old_epoch : old_epoch;
        if (stamp_log[t] !== want)
          fail($sformatf("admission at c+%0d stamped %0b", t - c, stamp_log[t]));
      end
    end
    traffic = 1'b0;
    wait_drain();
  endtask

  // EPOCH beside a commit and during the drain
  task automatic test_epoch_register();
    logic [1:0] resp;
    logic [31:0] data;
    longint c;
    longint read_at;
    logic earlier;
    wait_drain();
    earlier = model_active_at(cycle, 1);
    // a read accepted with the commit returns the old value
    fork
      commit_write(32'h1, resp, c);
      begin
        read_reg(A_EPOCH, data, resp);
        read_at = last_read_cycle;
      end
    join
    if (read_at != c) fail("EPOCH read not beside the commit");
    if (data !== {31'd0, earlier}) fail($sformatf("EPOCH beside the commit read %08x", data));
    read_reg(A_EPOCH, data, resp);
    if (data[0] !== !earlier) fail("EPOCH does not show the new epoch");
    if (data[1] !== model_busy_log[last_read_cycle]) fail("EPOCH drain bit");
    if (data[2] !== 1'b0) fail("digest busy set");
    wait_drain();
    expect_read(A_EPOCH, {31'd0, !earlier});
  endtask

  // a write and a commit at each cycle later a commit, with and without traffic
  task automatic test_drain(logic with_traffic, int departure_lag);
    logic [1:0] resp;
    logic [31:0] data;
    longint c;
    longint c2;
    traffic = with_traffic;
    flight  = departure_lag;
    for (int offset = 2; offset <= 7; offset++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int target = $urandom_range(0, 31);
        wait_drain();
        // a member of the idle epoch changes only outside the drain
        set_staging(random_image());
        commit_write(32'h1, resp, c);
        while (cycle < c + offset) tick();
        if (cycle != c + offset) fail("drain probe missed its cycle");
        case (kind)
          0: run_command(C_SET_IDLE, T_MATCH, offset, target);
          1: begin
            commit_write(32'h1, resp, c2);
            if (c2 != c + offset) fail("second commit missed its cycle");
          end
          default: run_command(C_READ, T_ROOT, 0, target % 8);
        endcase
      end
    end

    // long drain: poll EPOCH and refuse everything but READ until the old packets leave
    wait_drain();
    traffic = 1'b1;
    repeat (10) tick();
    commit_write(32'h1, resp, c);
    traffic = with_traffic;
    while (cycle < c + departure_lag + 20) begin
      read_reg(A_EPOCH, data, resp);
      if (data[1] !== model_busy_log[last_read_cycle]) begin
        fail($sformatf("EPOCH drain bit %0b at c+%0d", data[1], last_read_cycle - c));
      end
      case ($urandom_range(
          0, 4
      ))
        0: run_command(C_WRITE, T_MATCH, 3, $urandom_range(0, 31));
        1: run_command(C_CLEAR_IDLE, T_FLAG, 0, $urandom_range(0, 7));
        2: run_command(C_WRITE_BAD, T_TLV, 0, $urandom_range(0, 3));
        3: run_command(C_READ, T_MATCH, 4, $urandom_range(0, 31));
        default: begin
          if (model_busy) begin
            commit_write(32'h1, resp, c2);
          end
        end
      endcase
    end
    traffic = 1'b0;
    wait_drain();
  endtask

  // WRITE refused on an active member, its membership bits still change
  task automatic test_active_member();
    logic [1:0] resp;
    longint c;
    logic [511:0] image = kind_image();
    wait_drain();
    set_staging(image);
    run_command(C_WRITE, T_ROOT, 0, 4);
    run_command(C_SET_IDLE, T_ROOT, 0, 4);
    run_command(C_WRITE, T_ROOT, 0, 4);
    commit_write(32'h1, resp, c);
    wait_drain();
    set_staging(kind_image());
    run_command(C_WRITE, T_ROOT, 0, 4);
    run_command(C_WRITE_BAD, T_ROOT, 0, 4);
    check_entry(T_ROOT, 0, 4);
    run_command(C_SET_IDLE, T_ROOT, 0, 4);
    run_command(C_CLEAR_IDLE, T_ROOT, 0, 4);
    check_entry(T_ROOT, 0, 4);
    run_command(C_READ, T_ROOT, 0, 4);
    check_staging();
  endtask

  // random register and table traffic against the model
  task automatic test_random(int count);
    for (int n = 0; n < count; n++) begin
      int t = $urandom_range(0, TABLES - 1);
      int stage = $urandom_range(0, 12);
      int index = $urandom_range(0, TABLE_SIZE[t]);
      b_delay = $urandom_range(0, 2);
      r_delay = $urandom_range(0, 2);
      case ($urandom_range(
          0, 9
      ))
        0: set_staging(($urandom_range(0, 1) != 0) ? legal_hash_image() : random_image());
        1, 2: run_command(C_WRITE, t, stage, index);
        3: run_command(C_WRITE_BAD, t, stage, index);
        4: run_command(C_SET_IDLE, t, stage, index);
        5: run_command(C_CLEAR_IDLE, t, stage, index);
        6, 7: begin
          run_command(C_READ, t, stage, index);
          check_staging();
        end
        8: begin
          logic [1:0] resp;
          longint c;
          if (!model_busy) commit_write(32'h1, resp, c);
        end
        default: begin
          traffic = !traffic;
          flight  = $urandom_range(4, 60);
        end
      endcase
    end
    b_delay = 0;
    r_delay = 0;
    traffic = 1'b0;
    wait_drain();
    for (int t = 0; t < TABLES; t++) begin
      for (int i = 0; i < TABLE_SIZE[t]; i++) begin
        check_entry(t, (t == T_MATCH) ? i % TABLE_STAGES : 0, i);
      end
    end
  endtask

  // reset in the middle of a command and of a drain
  task automatic test_reset_midway();
    logic [1:0] resp;
    longint c;
    traffic = 1'b1;
    flight  = 40;
    set_staging(kind_image());
    run_command(C_WRITE, T_ROOT, 0, 1);
    commit_write(32'h1, resp, c);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = A_TBL_CMD;
    wdata   = cmd_word(C_READ, T_ROOT, 0, 1);
    repeat (2) tick();
    apply_reset(1);
    expect_read(A_EPOCH, 32'h0);
    expect_read(A_TBL_TAG, 32'h0);
    for (int w = 0; w < 16; w++) expect_read(A_TBL_DATA + 12'(4 * w), 32'h0);
    for (int i = 0; i < 8; i++) begin
      if (prof_if.root[i] !== '0 || prof_if.flag[i] !== '0) fail("profile survived reset");
    end
    for (int i = 0; i < 4; i++) begin
      if (prof_if.tlv[i] !== '0) fail("TLV profile survived reset");
    end
    for (int i = 0; i < 8; i++) begin
      if (prof_if.hash[i] !== '0) fail("hash profile survived reset");
    end
    if (prof_if.hash_good !== '1) fail("hash good bits after reset");
    if (epoch_if.active !== 1'b0) fail("epoch survived reset");
    set_staging(kind_image());
    run_command(C_WRITE, T_ROOT, 0, 1);
    check_entry(T_ROOT, 0, 1);
  endtask

  // admissions offered up to and including cycle t
  function automatic longint admits_until(longint t);
    longint last = -1;
    if (admit_log.exists(t)) return admit_log[t];
    if (admit_log.last(last) && last < t) return admit_log[last];
    return 0;
  endfunction

  // forced value, static because a force takes its value continuously
  logic [31:0] preset_low;

  // PKT_IN read as low then high word across the carry into bit 32, with the
  // address left on the bus between the two reads
  task automatic test_stats_pair(int count);
    logic [1:0] resp;
    logic [31:0] low_word;
    logic [31:0] high_word;
    longint preset;
    longint base;
    longint value;
    longint lowest;
    longint highest;
    longint low_at;
    int straddles = 0;
    traffic = 1'b0;
    for (int n = 0; n < count; n++) begin
      r_delay = $urandom_range(0, 3);
      repeat (6) tick();
      preset = 64'hffff_ffff - longint'($urandom_range(0, 40));

      // the checker's add property sees the jump, so it is off for this edge
      $assertoff;
      preset_low = preset[31:0];
      force u_dut.u_stats.u_pkt_in.low = preset_low;
      force u_dut.u_stats.u_pkt_in.high = 16'h0000;
      tick();
      release u_dut.u_stats.u_pkt_in.low;
      release u_dut.u_stats.u_pkt_in.high;
      base = admit_sum;
      traffic = 1'b1;
      tick();
      $asserton;

      read_reg(A_PKT_IN, low_word, resp);
      low_at = last_read_cycle;
      if (resp !== OKAY) fail("PKT_IN low read refused");
      repeat ($urandom_range(0, 16)) tick();
      read_reg(A_PKT_IN + 12'h4, high_word, resp);
      if (resp !== OKAY) fail("PKT_IN high read refused");
      traffic = 1'b0;

      // the low word counts the admissions of at least three cycles before its read
      value = longint'({high_word[15:0], low_word});
      lowest = preset + admits_until(low_at - 6) - base;
      highest = preset + admits_until(low_at) - base;
      if (lowest < preset) lowest = preset;
      if (high_word[31:16] !== 16'h0 || value < lowest || value > highest) begin
        fail($sformatf("PKT_IN read 0x%012h, expected 0x%012h to 0x%012h", value, lowest, highest));
      end
      if (value < 64'h1_0000_0000 && preset + admits_until(last_read_cycle - 3) - base >= 64'h1_0000_0000) begin
        straddles++;
      end
    end
    r_delay = 0;
    $display("[%0d] %0d PKT_IN pairs read across the carry", cycle, straddles);
    if (straddles == 0) fail("no PKT_IN pair was read across the carry");
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(32'd20261 + 32'(seed) - 1));
    apply_reset(4);
    $display("[%0d] reset_and_first_access", cycle);
    test_reset_and_first_access();
    $display("[%0d] registers", cycle);
    test_registers();
    $display("[%0d] write_orders", cycle);
    test_write_orders();
    $display("[%0d] pass_mode", cycle);
    test_pass_mode();
    $display("[%0d] tables", cycle);
    test_tables();
    $display("[%0d] commit_timing", cycle);
    test_commit_timing();
    $display("[%0d] epoch_register", cycle);
    test_epoch_register();
    $display("[%0d] drain", cycle);
    test_drain(1'b0, FLIGHT);
    $display("[%0d] drain", cycle);
    test_drain(1'b1, FLIGHT);
    $display("[%0d] drain", cycle);
    test_drain(1'b1, 9);
    $display("[%0d] active_member", cycle);
    test_active_member();
    $display("[%0d] hash_profiles", cycle);
    test_hash_profiles();
    $display("[%0d] validators", cycle);
    test_validators();
    $display("[%0d] validator_kinds", cycle);
    test_validator_kinds();
    $display("[%0d] random", cycle);
    test_random(400);
    $display("[%0d] reset_midway", cycle);
    test_reset_midway();
    $display("[%0d] stats_pair", cycle);
    test_stats_pair(40);
    tick();
    if (errors == 0) begin
      $display("TEST tb_cfg PASS");
      $finish;
    end else begin
      $display("TEST tb_cfg FAIL %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST tb_cfg FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0)) begin
      $display("TEST tb_cfg FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
