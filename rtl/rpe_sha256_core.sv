module rpe_sha256_core
  import rpe_sha256_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init,

    input  logic                               block_valid,
    output logic                               block_ready,
    input  logic [BLOCK_WORDS-1:0][WORD_W-1:0] block,
    input  logic                               block_last,

    output logic [HASH_WORDS-1:0][WORD_W-1:0] hash,
    output logic                              hash_done
);

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_ROUND,
    CORE_FINISH
  } core_state_e;

  core_state_e                               state;
  logic        [    ROUND_W-1:0]             round;
  logic                                      last_q;
  logic        [ HASH_WORDS-1:0][WORD_W-1:0] hash_q;
  logic        [ HASH_WORDS-1:0][WORD_W-1:0] work;
  logic        [BLOCK_WORDS-1:0][WORD_W-1:0] schedule;
  logic        [     WORD_W-1:0]             partial;
  logic                                      accept;

  assign block_ready = (state == CORE_IDLE);
  assign accept      = block_valid && block_ready;
  assign hash        = hash_q;
  assign hash_done   = (state == CORE_FINISH) && last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= CORE_IDLE;
      round  <= '0;
      last_q <= 1'b0;
    end else begin
      unique case (state)
        CORE_IDLE: begin
          if (accept) begin
            state  <= CORE_ROUND;
            round  <= '0;
            last_q <= block_last;
          end
        end
        CORE_ROUND: begin
          round <= round + 1'b1;
          if (round == ROUND_W'(ROUNDS - 1)) begin
            state <= CORE_FINISH;
          end
        end
        default: state <= CORE_IDLE;
      endcase
    end
  end

  // round, with h + K[t] + W[t] summed one cycle ahead
  logic [WORD_W-1:0] a;
  logic [WORD_W-1:0] b;
  logic [WORD_W-1:0] c;
  logic [WORD_W-1:0] d;
  logic [WORD_W-1:0] e;
  logic [WORD_W-1:0] f;
  logic [WORD_W-1:0] g;
  logic [WORD_W-1:0] choose;
  logic [WORD_W-1:0] majority;
  csa_t              temp1;
  csa_t              next_e_csa;
  csa_t              next_a_csa;
  csa_t              next_a_sum;
  logic [WORD_W-1:0] next_a;
  logic [WORD_W-1:0] next_e;

  assign a = work[0];
  assign b = work[1];
  assign c = work[2];
  assign d = work[3];
  assign e = work[4];
  assign f = work[5];
  assign g = work[6];

  assign choose = (e & f) ^ (~e & g);
  assign majority = (a & b) ^ (a & c) ^ (b & c);

  // T1 and T2 stay in carry-save form, leaving one carry-propagate add per new word
  assign temp1 = csa(partial, big_sigma1(e), choose);
  assign next_e_csa = csa(temp1.sum, temp1.carry, d);
  assign next_a_csa = csa(temp1.sum, temp1.carry, big_sigma0(a));
  assign next_a_sum = csa(next_a_csa.sum, next_a_csa.carry, majority);
  assign next_e = next_e_csa.sum + next_e_csa.carry;
  assign next_a = next_a_sum.sum + next_a_sum.carry;

  // next round's partial sum and schedule word
  logic [ROUND_W-1:0] round_next;
  csa_t               partial_csa;
  logic [ WORD_W-1:0] partial_next;
  csa_t               schedule_low;
  csa_t               schedule_csa;
  logic [ WORD_W-1:0] schedule_next;

  assign round_next = round + 1'b1;
  assign partial_csa = csa(g, ROUND_K[round_next], schedule[1]);
  assign partial_next = partial_csa.sum + partial_csa.carry;
  assign schedule_low = csa(small_sigma1(schedule[14]), schedule[9], small_sigma0(schedule[1]));
  assign schedule_csa = csa(schedule_low.sum, schedule_low.carry, schedule[0]);
  assign schedule_next = schedule_csa.sum + schedule_csa.carry;

  // first round's partial sum from the chaining value
  csa_t              start_csa;
  logic [WORD_W-1:0] start_partial;

  assign start_csa = csa(hash_q[HASH_WORDS-1], ROUND_K[0], block[0]);
  assign start_partial = start_csa.sum + start_csa.carry;

  // working variables and schedule
  always_ff @(posedge clk) begin
    if (accept) begin
      work     <= hash_q;
      schedule <= block;
      partial  <= start_partial;
    end else if (state == CORE_ROUND) begin
      work     <= {work[HASH_WORDS-2:0], next_a};
      work[4]  <= next_e;
      schedule <= {schedule_next, schedule[BLOCK_WORDS-1:1]};
      partial  <= partial_next;
    end
  end

  // chaining value
  always_ff @(posedge clk) begin
    if (init) begin
      for (int i = 0; i < HASH_WORDS; i++) begin
        hash_q[i] <= HASH_INIT[i];
      end
    end else if (state == CORE_FINISH) begin
      for (int i = 0; i < HASH_WORDS; i++) begin
        hash_q[i] <= hash_q[i] + work[i];
      end
    end
  end

endmodule
