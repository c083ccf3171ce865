module rpe_sha256_pad
  import rpe_sha256_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,

    input  logic              word_valid,
    output logic              word_ready,
    input  logic [WORD_W-1:0] word,
    input  logic              message_end,

    output logic                               block_valid,
    input  logic                               block_ready,
    output logic [BLOCK_WORDS-1:0][WORD_W-1:0] block,
    output logic                               block_last
);

  typedef enum logic [1:0] {
    PAD_IDLE,
    PAD_MESSAGE,
    PAD_MARK,
    PAD_TAIL
  } pad_state_e;

  pad_state_e                               state;
  logic       [  BLOCK_IDX_W:0]             fill;
  logic       [BLOCK_IDX_W-1:0]             position;
  logic       [    COUNT_W-1:0]             count;
  logic                                     spill;
  logic       [BLOCK_WORDS-1:0][WORD_W-1:0] buffer;
  logic                                     full;
  logic                                     take;
  logic                                     put;
  logic       [     WORD_W-1:0]             put_word;
  logic       [   LENGTH_W-1:0]             length;

  assign full        = fill[BLOCK_IDX_W];
  assign position    = fill[BLOCK_IDX_W-1:0];
  assign block_valid = full;
  assign block       = buffer;
  assign take        = block_valid && block_ready;
  assign word_ready  = (state == PAD_MESSAGE) && !full;
  assign length      = LENGTH_W'(count) << $clog2(WORD_W);

  // a mark in the last two words of a block leaves no room for the length, which then goes in
  // one more block after zeros
  assign block_last  = (state == PAD_TAIL) && !spill;

  always_comb begin
    put      = 1'b0;
    put_word = '0;
    unique case (state)
      PAD_MESSAGE: begin
        put      = word_valid && !full;
        put_word = word;
      end
      PAD_MARK: begin
        put      = !full;
        put_word = MARK_WORD;
      end
      PAD_TAIL: begin
        put = !full;
        if (!spill && (position == BLOCK_IDX_W'(LENGTH_HIGH_POS))) begin
          put_word = length[LENGTH_W-1:WORD_W];
        end else if (!spill && (position == BLOCK_IDX_W'(LENGTH_LOW_POS))) begin
          put_word = length[WORD_W-1:0];
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PAD_IDLE;
      fill  <= '0;
      count <= '0;
      spill <= 1'b0;
    end else if (start) begin
      state <= PAD_MESSAGE;
      fill  <= '0;
      count <= '0;
      spill <= 1'b0;
    end else begin
      if (take) begin
        fill  <= '0;
        spill <= 1'b0;
        if (block_last) begin
          state <= PAD_IDLE;
        end
      end else if (put) begin
        fill <= fill + 1'b1;
      end

      unique case (state)
        PAD_MESSAGE: begin
          if (put) begin
            count <= count + 1'b1;
          end
          if (message_end) begin
            state <= PAD_MARK;
          end
        end
        PAD_MARK: begin
          if (put) begin
            state <= PAD_TAIL;
            spill <= (position >= BLOCK_IDX_W'(LENGTH_HIGH_POS));
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (put) begin
      buffer[position] <= put_word;
    end
  end

endmodule
