module rpe_cfg
  import rpe_pkg::*;
#(
    parameter int SKID_DEPTH = DEFAULT_SKID_DEPTH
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

    input logic [31:0] rx_dropped,
    input logic [31:0] rx_truncated,
    input logic [31:0] rx_stray
);

  localparam int WORD_ADDR_W = 10;

  // word addresses, the byte lane bits are ignored
  localparam logic [WORD_ADDR_W-1:0] WORD_ID = REG_ID[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_PARAMS = REG_PARAMS[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_EPOCH = REG_EPOCH[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_COMMIT = REG_COMMIT[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_TBL_CMD = REG_TBL_CMD[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_TBL_TAG = REG_TBL_TAG[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_PAR_STATUS = REG_PAR_STATUS[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_RX_DROPPED = REG_RX_DROPPED[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_RX_TRUNC = REG_RX_TRUNCATED[11:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_RX_STRAY = REG_RX_STRAY[11:2];
  localparam logic [WORD_ADDR_W-5:0] WORD_TBL_DATA_BASE = REG_TBL_DATA[11:6];

  logic                                 wr_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  // byte lane bits, every access is a whole word
  logic       [             11:0]       wr_addr;
  logic       [             11:0]       rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [             31:0]       wr_data;
  logic                                 wr_done;
  logic                                 wr_error;
  logic       [             31:0]       rd_data;
  logic                                 rd_error;

  logic                                 cmd_fire;
  logic                                 cmd_done;
  logic                                 cmd_error;
  logic                                 cmd_busy;
  logic       [STAGING_WORDS-1:0][31:0] staging;
  entry_tag_t                           tag;

  logic                                 active;
  logic                                 drain_busy;
  logic                                 digest_busy;
  logic                                 busy;
  logic                                 commit;

  /* verilator lint_off UNUSEDSIGNAL */
  // the drain reads the counts inside u_epoch
  logic       [       EPOCHS-1:0][ 7:0] inflight;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                 par_sticky;
  logic       [              3:0]       par_table;
  logic       [              3:0]       par_stage;
  logic       [              4:0]       par_index;
  logic                                 irq_enable;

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

  // write decode
  logic [WORD_ADDR_W-1:0] wr_word;
  logic                   wr_data_reg;
  logic                   wr_known;

  assign wr_word = wr_addr[11:2];
  assign wr_data_reg = (wr_word[WORD_ADDR_W-1:4] == WORD_TBL_DATA_BASE);
  assign wr_known    = wr_data_reg
                    || (wr_word == WORD_COMMIT)
                    || (wr_word == WORD_TBL_CMD)
                    || (wr_word == WORD_PAR_STATUS)
                    || (wr_word == WORD_IRQ_ENABLE);

  assign digest_busy = 1'b0;
  assign busy = drain_busy || digest_busy;
  assign cmd_fire = wr_fire && (wr_word == WORD_TBL_CMD);
  assign commit = wr_fire && (wr_word == WORD_COMMIT) && wr_data[0] && !busy;

  always_comb begin
    wr_done  = wr_fire;
    wr_error = !wr_known;
    if (wr_word == WORD_COMMIT) begin
      wr_error = wr_data[0] && busy;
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
      .cmd_done   (cmd_done),
      .cmd_error  (cmd_error),
      .cmd_busy   (cmd_busy),
      .staging    (staging),
      .tag        (tag),
      .tbl        (tbl),
      .prof       (prof)
  );

  rpe_epoch_ctrl u_epoch (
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

  // parity error latch, its event inputs are tied low
  logic       par_event;
  logic [3:0] par_event_table;
  logic [3:0] par_event_stage;
  logic [4:0] par_event_index;

  assign par_event       = 1'b0;
  assign par_event_table = '0;
  assign par_event_stage = '0;
  assign par_event_index = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      par_sticky <= 1'b0;
      par_table  <= '0;
      par_stage  <= '0;
      par_index  <= '0;
      irq_enable <= 1'b0;
    end else begin
      if (par_event && !par_sticky) begin
        par_sticky <= 1'b1;
        par_table  <= par_event_table;
        par_stage  <= par_event_stage;
        par_index  <= par_event_index;
      end else if (wr_fire && (wr_word == WORD_PAR_STATUS) && wr_data[0]) begin
        par_sticky <= 1'b0;
      end
      if (wr_fire && (wr_word == WORD_IRQ_ENABLE)) begin
        irq_enable <= wr_data[0];
      end
    end
  end

  assign irq = par_sticky && irq_enable;

  // read mux
  logic [WORD_ADDR_W-1:0] rd_word;

  assign rd_word = rd_addr[11:2];

  always_comb begin
    rd_data  = '0;
    rd_error = 1'b0;
    if (rd_word[WORD_ADDR_W-1:4] == WORD_TBL_DATA_BASE) begin
      rd_data = staging[rd_word[3:0]];
    end else begin
      unique case (rd_word)
        WORD_ID: rd_data = ID_VALUE;
        WORD_PARAMS: rd_data = params_value(8'(SKID_DEPTH));
        WORD_EPOCH: rd_data = {29'd0, digest_busy, drain_busy, active};
        WORD_COMMIT: rd_data = '0;
        WORD_TBL_CMD: rd_data = '0;
        WORD_TBL_TAG: rd_data = {27'd0, tag.parity, tag.member_check, tag.member};
        WORD_PAR_STATUS: rd_data = {11'd0, par_index, 4'd0, par_stage, par_table, 3'd0, par_sticky};
        WORD_IRQ_ENABLE: rd_data = {31'd0, irq_enable};
        WORD_RX_DROPPED: rd_data = rx_dropped;
        WORD_RX_TRUNC: rd_data = rx_truncated;
        WORD_RX_STRAY: rd_data = rx_stray;
        default: rd_error = 1'b1;
      endcase
    end
  end

endmodule
