module rpe_cfg
  import rpe_pkg::*;
#(
    parameter int SKID_DEPTH   = DEFAULT_SKID_DEPTH,
    parameter int PASS_LATENCY = LATENCY2
) (
    input logic clk,
    input logic rst_n,

    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq,

    rpe_tbl_if.cfg   tbl,
    rpe_prof_if.cfg  prof,
    rpe_epoch_if.cfg epoch,

    input logic advance,
    rpe_report_if.sink report[LANES],
    input logic [SEGMENTS-1:0] tx_start,
    input logic [SEGMENTS-1:0] tx_end,
    input logic [SEGMENTS*L4_CHECKS*$bits(l4_result_e)-1:0] tx_l4,
    input logic [SEGMENTS*$bits(ip_length_result_e)-1:0] tx_ip_length,

    input logic [31:0] rx_dropped,
    input logic [31:0] rx_truncated,
    input logic [31:0] rx_stray,

    // second pass mode, written only while no packet is behind the receive port
    input  logic datapath_empty,
    output logic pass_enable,
    output logic pass_clear
);

  localparam int INFLIGHT_W = $clog2(SEGMENTS * 128);

  if (SKID_DEPTH > 255) begin : g_depth_check
    $error("rpe_cfg: skid depth does not fit its PARAMS field");
  end

  // a full beat of admissions per cycle for the longest latency must fit the in-flight counts
  if (PASS_LATENCY > 255 || SEGMENTS * (PASS_LATENCY + 1) >= (1 << INFLIGHT_W)) begin : g_pass_check
    $error("rpe_cfg: second pass latency does not fit PASS_STATUS or the in-flight counts");
  end

  // word addresses, the byte lane bits are ignored
  localparam logic [REG_WORD_W-1:0] WORD_ID = REG_ID[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_PARAMS = REG_PARAMS[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_VERSION = REG_VERSION[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_CAPS = REG_CAPS[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_EPOCH = REG_EPOCH[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_COMMIT = REG_COMMIT[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_PASS_CTRL = REG_PASS_CTRL[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_PASS_STATUS = REG_PASS_STATUS[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_TBL_CMD = REG_TBL_CMD[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_TBL_TAG = REG_TBL_TAG[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_RX_DROPPED = REG_RX_DROPPED[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_RX_TRUNC = REG_RX_TRUNCATED[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_RX_STRAY = REG_RX_STRAY[11:2];
  localparam logic [REG_WORD_W-5:0] WORD_TBL_DATA_BASE = REG_TBL_DATA[11:6];

  logic                                           wr_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  // byte lane bits, every access is a whole word
  logic       [             11:0]                 wr_addr;
  logic       [             11:0]                 rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [             31:0]                 wr_data;
  logic                                           wr_done;
  logic                                           wr_error;
  logic       [             31:0]                 rd_data;
  logic                                           rd_error;

  logic                                           cmd_fire;
  logic                                           cmd_done;
  logic                                           cmd_error;
  logic                                           cmd_busy;
  logic       [STAGING_WORDS-1:0][          31:0] staging;
  entry_tag_t                                     tag;

  logic                                           active;
  logic                                           drain_busy;
  logic                                           digest_busy;
  logic                                           busy;
  logic                                           commit;

  logic       [       EPOCHS-1:0][INFLIGHT_W-1:0] inflight;
  logic                                           block_empty;
  logic                                           pass_write;

  logic                                           image_change;
  logic                                           cmd_store;
  logic       [      STAGE_W-1:0]                 digest_rd_stage;
  logic       [  ENTRY_IDX_W-1:0]                 digest_rd_index;

  rpe_axil_slave u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_fire       (wr_fire),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_hold       (cmd_busy),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  // register blocks
  localparam int BLOCKS = 3;
  localparam int BLOCK_PAR = 0;
  localparam int BLOCK_DIGEST = 1;
  localparam int BLOCK_STATS = 2;

  localparam logic [11:0] PAR_BASE = REG_PAR_STATUS;
  localparam logic [11:0] PAR_LIMIT = 12'h0a0;

  rpe_reg_if block_regs[BLOCKS] ();

  function automatic logic [BLOCKS-1:0] block_of(logic [REG_WORD_W-1:0] word);
    logic [11:0] word_address;
    word_address = {word, 2'b00};
    block_of = '0;
    block_of[BLOCK_PAR] = (word_address >= PAR_BASE) && (word_address < PAR_LIMIT);
    block_of[BLOCK_DIGEST] = (word_address >= REG_DIGEST_BASE) && (word_address < REG_DIGEST_LIMIT);
    block_of[BLOCK_STATS] = (word_address >= REG_STATS_BASE) && (word_address < REG_STATS_LIMIT);
  endfunction

  logic [BLOCKS-1:0] wr_block;
  logic [BLOCKS-1:0] rd_block;
  logic [BLOCKS-1:0] block_wr_error;
  logic [BLOCKS-1:0] block_rd_error;
  logic [BLOCKS-1:0][31:0] block_rd_data;

  assign wr_block = block_of(wr_addr[11:2]);
  assign rd_block = block_of(rd_addr[11:2]);

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    assign block_regs[b].wr_en = wr_fire && wr_block[b];
    assign block_regs[b].wr_word = wr_addr[11:2];
    assign block_regs[b].wr_data = wr_data;
    assign block_regs[b].rd_en = s_axil_arvalid && s_axil_arready && rd_block[b];
    assign block_regs[b].rd_word = rd_addr[11:2];
    assign block_wr_error[b] = block_regs[b].wr_error;
    assign block_rd_error[b] = block_regs[b].rd_error;
    assign block_rd_data[b] = block_regs[b].rd_data;
  end

  // write decode
  logic [REG_WORD_W-1:0] wr_word;
  logic                  wr_data_reg;
  logic                  wr_known;

  assign wr_word = wr_addr[11:2];
  assign wr_data_reg = (wr_word[REG_WORD_W-1:4] == WORD_TBL_DATA_BASE);
  assign wr_known    = wr_data_reg
                    || (wr_word == WORD_COMMIT)
                    || (wr_word == WORD_PASS_CTRL)
                    || (wr_word == WORD_TBL_CMD);

  assign busy = drain_busy || digest_busy;
  assign cmd_fire = wr_fire && (wr_word == WORD_TBL_CMD);
  assign commit = wr_fire && (wr_word == WORD_COMMIT) && wr_data[0] && !busy;

  always_comb begin
    wr_done  = wr_fire;
    wr_error = !wr_known;
    for (int b = 0; b < BLOCKS; b++) begin
      if (wr_block[b]) begin
        wr_error = block_wr_error[b];
      end
    end
    if (wr_word == WORD_COMMIT) begin
      wr_error = wr_data[0] && busy;
    end else if (wr_word == WORD_PASS_CTRL) begin
      wr_error = !block_empty;
    end else if (wr_word == WORD_TBL_CMD) begin
      wr_done  = cmd_done;
      wr_error = cmd_error;
    end
    if (cmd_busy) begin
      wr_done  = cmd_done;
      wr_error = cmd_error;
    end
  end

  rpe_table_ctrl u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_fire   (cmd_fire),
      .cmd_word   (wr_data),
      .data_write (wr_fire && wr_data_reg),
      .data_select(wr_word[3:0]),
      .data_value (wr_data),
      .active     (active),
      .busy       (busy),
      .read_share (digest_busy),
      .share_stage(digest_rd_stage),
      .share_index(digest_rd_index),
      .cmd_store  (cmd_store),
      .cmd_done   (cmd_done),
      .cmd_error  (cmd_error),
      .cmd_busy   (cmd_busy),
      .staging    (staging),
      .tag        (tag),
      .tbl        (tbl),
      .prof       (prof)
  );

  rpe_epoch_ctrl #(
      .INFLIGHT_W(INFLIGHT_W)
  ) u_epoch (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit      (commit),
      .active      (active),
      .drain_busy  (drain_busy),
      .admit_active(epoch.active),
      .admit       (epoch.admit),
      .admit_epoch (epoch.admit_epoch),
      .depart      (epoch.depart),
      .depart_epoch(epoch.depart_epoch),
      .inflight    (inflight)
  );

  // second pass mode
  assign block_empty = datapath_empty && (inflight[0] == '0) && (inflight[1] == '0);
  assign pass_write  = wr_fire && (wr_word == WORD_PASS_CTRL) && block_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_enable <= 1'b0;
      pass_clear  <= 1'b0;
    end else begin
      if (pass_write) begin
        pass_enable <= wr_data[0];
      end
      pass_clear <= pass_write;
    end
  end

  // an accepted command other than a read, or a commit, changes the idle image
  assign image_change = commit || cmd_store;

  rpe_par_capture u_par_capture (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .report  (report),
      .regs    (block_regs[BLOCK_PAR]),
      .irq     (irq)
  );

  rpe_digest u_digest (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (block_regs[BLOCK_DIGEST]),
      .idle_epoch  (!active),
      .image_change(image_change),
      .drain_busy  (drain_busy),
      .busy        (digest_busy),
      .rd_stage    (digest_rd_stage),
      .rd_index    (digest_rd_index),
      .rd_store    (tbl.rd_store),
      .root        (prof.root),
      .flag        (prof.flag),
      .tlv         (prof.tlv),
      .hash_prof   (prof.hash)
  );

  rpe_stats u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .report      (report),
      .admit       (epoch.admit),
      .tx_start    (tx_start),
      .tx_end      (tx_end),
      .tx_l4       (tx_l4),
      .tx_ip_length(tx_ip_length),
      .regs        (block_regs[BLOCK_STATS])
  );

  // read mux
  logic [REG_WORD_W-1:0] rd_word;

  assign rd_word = rd_addr[11:2];

  always_comb begin
    rd_data  = '0;
    rd_error = 1'b0;
    if (|rd_block) begin
      for (int b = 0; b < BLOCKS; b++) begin
        if (rd_block[b]) begin
          rd_data  = block_rd_data[b];
          rd_error = block_rd_error[b];
        end
      end
    end else if (rd_word[REG_WORD_W-1:4] == WORD_TBL_DATA_BASE) begin
      rd_data = staging[rd_word[3:0]];
    end else begin
      unique case (rd_word)
        WORD_ID: rd_data = ID_VALUE;
        WORD_PARAMS: rd_data = params_value(8'(SKID_DEPTH));
        WORD_VERSION: rd_data = VERSION_VALUE;
        WORD_CAPS: rd_data = CAPS_VALUE;
        WORD_EPOCH: rd_data = {29'd0, digest_busy, drain_busy, active};
        WORD_COMMIT: rd_data = '0;
        WORD_PASS_CTRL: rd_data = {31'd0, pass_enable};
        WORD_PASS_STATUS: rd_data = {16'd0, 8'(PASS_LATENCY), 7'd0, block_empty};
        WORD_TBL_CMD: rd_data = '0;
        WORD_TBL_TAG: rd_data = {27'd0, tag.parity, tag.member_check, tag.member};
        WORD_RX_DROPPED: rd_data = rx_dropped;
        WORD_RX_TRUNC: rd_data = rx_truncated;
        WORD_RX_STRAY: rd_data = rx_stray;
        default: rd_error = 1'b1;
      endcase
    end
  end

endmodule
