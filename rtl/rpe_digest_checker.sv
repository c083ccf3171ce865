module rpe_digest_checker
  import rpe_pkg::*;
  import rpe_sha256_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic running,
    input logic valid,
    input logic start_request,
    input logic start,
    input logic drain_busy,
    input logic image_change,

    input logic        rd_en,
    input logic        rd_hash,
    input logic [31:0] rd_data,

    input logic              word_valid,
    input logic              word_ready,
    input logic [WORD_W-1:0] word,
    input logic              message_end,

    input logic                               block_valid,
    input logic                               block_ready,
    input logic [BLOCK_WORDS-1:0][WORD_W-1:0] block,
    input logic                               block_last,
    input logic                               hash_done
);

  localparam int SCAN_ENTRIES = STAGES * ENTRIES + ROOTS + FLAG_PROFILES + TLV_PROFILES +
      HASH_PROFILES;
  localparam int IMAGE_WORDS_MAX = SCAN_ENTRIES * (STAGING_WORDS + 1);
  localparam int BLOCKS_MAX = (IMAGE_WORDS_MAX + 3 + BLOCK_WORDS - 1) / BLOCK_WORDS;

  // two cycles a round is the most the digest may take
  localparam int CYCLES_MAX = BLOCKS_MAX * (2 * ROUNDS + 2) + SCAN_ENTRIES;
  localparam int CYCLE_COUNT_W = $clog2(CYCLES_MAX + 1);

  logic                     ended;
  logic [CYCLE_COUNT_W-1:0] elapsed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended   <= 1'b0;
      elapsed <= '0;
    end else begin
      if (start) begin
        ended   <= 1'b0;
        elapsed <= '0;
      end else begin
        if (message_end) begin
          ended <= 1'b1;
        end
        if (running && (elapsed != '1)) begin
          elapsed <= elapsed + 1'b1;
        end
      end
    end
  end

  // reset ends a digest and its result
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !running && !valid);

  // start and result
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running && !drain_busy);
  a_valid_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid && running));
  a_hash_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) hash_done |-> running && ended);
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) message_end |-> running && !ended);
  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> elapsed < CYCLE_COUNT_W'(
      CYCLES_MAX
  ));

  // the image holds still while it is read
  a_image_still :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> !image_change);

  a_hash_hidden :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && rd_hash && !valid |-> rd_data == '0);

  // word and block handshakes
  a_word_held :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      word_valid && !word_ready |=> word_valid && $stable(
      word
  ));
  a_end_after_words :
  assert property (@(posedge clk) disable iff (!rst_n) message_end |-> !word_valid);
  a_block_held :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      block_valid && !block_ready |=> block_valid && $stable(
      block
  ) && $stable(
      block_last
  ));

  c_refused_start :
  cover property (@(posedge clk) disable iff (!rst_n) start_request && !start);
  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) hash_done);

endmodule

bind rpe_digest rpe_digest_checker u_digest_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .running      (running),
    .valid        (valid),
    .start_request(start_request),
    .start        (start),
    .drain_busy   (drain_busy),
    .image_change (image_change),
    .rd_en        (regs.rd_en),
    .rd_hash      (regs.rd_word[REG_WORD_W-1:3] == REG_DIGEST0[11:5]),
    .rd_data      (regs.rd_data),
    .word_valid   (word_valid),
    .word_ready   (word_ready),
    .word         (word),
    .message_end  (message_end),
    .block_valid  (block_valid),
    .block_ready  (block_ready),
    .block        (block),
    .block_last   (block_last),
    .hash_done    (hash_done)
);
