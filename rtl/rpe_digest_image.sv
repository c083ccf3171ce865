module rpe_digest_image
  import rpe_pkg::*;
  import rpe_sha256_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic idle_epoch,

    output logic         [      STAGE_W-1:0] rd_stage,
    output logic         [  ENTRY_IDX_W-1:0] rd_index,
    input  match_store_t                     rd_store,
    input  root_store_t  [        ROOTS-1:0] root,
    input  flag_store_t  [FLAG_PROFILES-1:0] flag,
    input  tlv_store_t   [ TLV_PROFILES-1:0] tlv,
    input  hash_store_t  [HASH_PROFILES-1:0] hash,

    output logic              word_valid,
    input  logic              word_ready,
    output logic [WORD_W-1:0] word,
    output logic              message_end
);

  localparam int IMAGE_WORDS = STAGING_WORDS;
  localparam int ENTRY_WORDS = IMAGE_WORDS + 1;
  localparam int WORD_IDX_W = $clog2(ENTRY_WORDS);
  localparam int MATCH_WORDS = ($bits(match_entry_t) + WORD_W - 1) / WORD_W;
  localparam int ROOT_WORDS = ($bits(root_entry_t) + WORD_W - 1) / WORD_W;
  localparam int FLAG_WORDS = ($bits(flag_prof_t) + WORD_W - 1) / WORD_W;
  localparam int TLV_WORDS = ($bits(tlv_prof_t) + WORD_W - 1) / WORD_W;
  localparam int HASH_PROF_WORDS = ($bits(hash_prof_t) + WORD_W - 1) / WORD_W;

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_RUN,
    SCAN_FLUSH
  } scan_state_e;

  scan_state_e                   state;
  table_e                        table_q;
  logic        [    STAGE_W-1:0] stage_q;
  logic        [TABLE_IDX_W-1:0] index_q;
  logic                          last_index;
  logic                          load;

  assign rd_stage = stage_q;
  assign rd_index = index_q[ENTRY_IDX_W-1:0];

  // entry at the pointer
  logic                  read_member;
  logic [ STAGING_W-1:0] read_image;
  logic [WORD_IDX_W-1:0] read_words;
  logic [    WORD_W-1:0] read_header;

  always_comb begin
    unique case (table_q)
      TBL_ROOT: begin
        read_member = root[index_q[ROOT_IDX_W-1:0]].tag.member[idle_epoch];
        read_image  = STAGING_W'(root[index_q[ROOT_IDX_W-1:0]].entry);
        read_words  = WORD_IDX_W'(ROOT_WORDS);
        last_index  = (index_q == TABLE_IDX_W'(ROOTS - 1));
      end
      TBL_FLAG: begin
        read_member = flag[index_q[FLAG_PROF_W-1:0]].tag.member[idle_epoch];
        read_image  = STAGING_W'(flag[index_q[FLAG_PROF_W-1:0]].entry);
        read_words  = WORD_IDX_W'(FLAG_WORDS);
        last_index  = (index_q == TABLE_IDX_W'(FLAG_PROFILES - 1));
      end
      TBL_TLV: begin
        read_member = tlv[index_q[TLV_PROF_W-1:0]].tag.member[idle_epoch];
        read_image  = STAGING_W'(tlv[index_q[TLV_PROF_W-1:0]].entry);
        read_words  = WORD_IDX_W'(TLV_WORDS);
        last_index  = (index_q == TABLE_IDX_W'(TLV_PROFILES - 1));
      end
      TBL_HASH: begin
        read_member = hash[index_q[HASH_PROF_W-1:0]].tag.member[idle_epoch];
        read_image  = STAGING_W'(hash[index_q[HASH_PROF_W-1:0]].entry);
        read_words  = WORD_IDX_W'(HASH_PROF_WORDS);
        last_index  = (index_q == TABLE_IDX_W'(HASH_PROFILES - 1));
      end
      default: begin
        read_member = rd_store.tag.member[idle_epoch];
        read_image  = STAGING_W'(rd_store.entry);
        read_words  = WORD_IDX_W'(MATCH_WORDS);
        last_index  = (index_q == TABLE_IDX_W'(ENTRIES - 1));
      end
    endcase
  end

  // header bytes in message order: table, stage, index, zero
  assign read_header = {BYTE_W'(0), BYTE_W'(index_q), BYTE_W'(stage_q), BYTE_W'(table_q)};

  // entry being sent, header in word 0
  logic                               entry_valid;
  logic [ENTRY_WORDS-1:0][WORD_W-1:0] entry_q;
  logic [ WORD_IDX_W-1:0]             entry_last;
  logic [ WORD_IDX_W-1:0]             word_index;
  logic                               sent;
  logic                               sent_last;

  assign word_valid  = entry_valid;
  assign word        = byte_swap(entry_q[word_index]);
  assign sent        = word_valid && word_ready;
  assign sent_last   = sent && (word_index == entry_last);
  assign load        = (state == SCAN_RUN) && (!entry_valid || sent_last);
  assign message_end = (state == SCAN_FLUSH) && !entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= SCAN_IDLE;
      table_q     <= TBL_MATCH;
      stage_q     <= '0;
      index_q     <= '0;
      entry_valid <= 1'b0;
      word_index  <= '0;
      entry_last  <= '0;
    end else if (start) begin
      state       <= SCAN_RUN;
      table_q     <= TBL_MATCH;
      stage_q     <= '0;
      index_q     <= '0;
      entry_valid <= 1'b0;
      word_index  <= '0;
    end else begin
      if (load) begin
        entry_valid <= read_member;
        entry_last  <= read_words;
        word_index  <= '0;
      end else if (sent_last) begin
        entry_valid <= 1'b0;
      end else if (sent) begin
        word_index <= word_index + 1'b1;
      end

      // pointer, in table order
      if (load) begin
        index_q <= index_q + 1'b1;
        if (last_index) begin
          index_q <= '0;
          if ((table_q == TBL_MATCH) && (stage_q != STAGE_W'(STAGES - 1))) begin
            stage_q <= stage_q + 1'b1;
          end else if (table_q == TBL_HASH) begin
            state <= SCAN_FLUSH;
          end else begin
            table_q <= table_e'(table_q + 1'b1);
            stage_q <= '0;
          end
        end
      end

      if (message_end) begin
        state <= SCAN_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      entry_q <= {read_image, read_header};
    end
  end

endmodule
