module rpe_digest
  import rpe_pkg::*;
  import rpe_sha256_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rpe_reg_if.block regs,

    input  logic idle_epoch,
    input  logic image_change,
    input  logic drain_busy,
    output logic busy,

    output logic         [      STAGE_W-1:0] rd_stage,
    output logic         [  ENTRY_IDX_W-1:0] rd_index,
    input  match_store_t                     rd_store,
    input  root_store_t  [        ROOTS-1:0] root,
    input  flag_store_t  [FLAG_PROFILES-1:0] flag,
    input  tlv_store_t   [ TLV_PROFILES-1:0] tlv,
    input  hash_store_t  [HASH_PROFILES-1:0] hash_prof
);

  localparam int HASH_IDX_W = $clog2(HASH_WORDS);
  localparam logic [REG_WORD_W-1:0] WORD_CTRL = REG_DIGEST_CTRL[11:2];
  localparam logic [REG_WORD_W-1:0] WORD_STATUS = REG_DIGEST_STATUS[11:2];
  localparam logic [REG_WORD_W-HASH_IDX_W-1:0] WORD_HASH = REG_DIGEST0[11:2+HASH_IDX_W];

  logic running;
  logic valid;
  logic start_request;
  logic start;
  logic hash_done;

  // control
  assign start_request = regs.wr_en && (regs.wr_word == WORD_CTRL) && regs.wr_data[0];
  assign start = start_request && !running && !drain_busy;
  assign busy = running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      valid   <= 1'b0;
    end else begin
      if (start) begin
        running <= 1'b1;
      end else if (hash_done) begin
        running <= 1'b0;
      end

      if (start || image_change) begin
        valid <= 1'b0;
      end else if (hash_done) begin
        valid <= 1'b1;
      end
    end
  end

  // registers
  logic [HASH_WORDS-1:0][WORD_W-1:0] hash;

  assign regs.wr_error = (regs.wr_word != WORD_CTRL) || (regs.wr_data[0] && (running || drain_busy));

  always_comb begin
    regs.rd_data  = '0;
    regs.rd_error = 1'b0;
    if (regs.rd_word[REG_WORD_W-1:HASH_IDX_W] == WORD_HASH) begin
      if (valid) begin
        regs.rd_data = hash[regs.rd_word[HASH_IDX_W-1:0]];
      end
    end else if (regs.rd_word == WORD_STATUS) begin
      regs.rd_data = {30'd0, valid, running};
    end else if (regs.rd_word != WORD_CTRL) begin
      regs.rd_error = 1'b1;
    end
  end

  // table image, padding and compression
  logic                               word_valid;
  logic                               word_ready;
  logic [     WORD_W-1:0]             word;
  logic                               message_end;
  logic                               block_valid;
  logic                               block_ready;
  logic [BLOCK_WORDS-1:0][WORD_W-1:0] block;
  logic                               block_last;

  rpe_digest_image u_image (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .idle_epoch (idle_epoch),
      .rd_stage   (rd_stage),
      .rd_index   (rd_index),
      .rd_store   (rd_store),
      .root       (root),
      .flag       (flag),
      .tlv        (tlv),
      .hash       (hash_prof),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word       (word),
      .message_end(message_end)
  );

  rpe_sha256_pad u_pad (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word       (word),
      .message_end(message_end),
      .block_valid(block_valid),
      .block_ready(block_ready),
      .block      (block),
      .block_last (block_last)
  );

  rpe_sha256_core u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (start),
      .block_valid(block_valid),
      .block_ready(block_ready),
      .block      (block),
      .block_last (block_last),
      .hash       (hash),
      .hash_done  (hash_done)
  );

endmodule
