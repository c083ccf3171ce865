module rpe_out_buffer
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                            push,
    input beat_t                                           push_beat,
    input logic              [SEGMENTS-1:0][     MD_W-1:0] push_meta,
    input logic              [SEGMENTS-1:0][ STATUS_W-1:0] push_status,
    input l4_result_e        [SEGMENTS-1:0][L4_CHECKS-1:0] push_l4,
    input ip_length_result_e [SEGMENTS-1:0]                push_ip_length,

    output logic                                            out_valid,
    input  logic                                            out_ready,
    output beat_t                                           out_beat,
    output logic              [SEGMENTS-1:0][     MD_W-1:0] out_meta,
    output logic              [SEGMENTS-1:0][ STATUS_W-1:0] out_status,
    output l4_result_e        [SEGMENTS-1:0][L4_CHECKS-1:0] out_l4,
    output ip_length_result_e [SEGMENTS-1:0]                out_ip_length
);

  typedef struct packed {
    beat_t                             beat;
    logic [SEGMENTS-1:0][MD_W-1:0]     meta;
    logic [SEGMENTS-1:0][STATUS_W-1:0] status;
    l4_result_e [SEGMENTS-1:0][L4_CHECKS-1:0] l4;
    ip_length_result_e [SEGMENTS-1:0]          ip_length;
  } entry_t;

  entry_t head;
  entry_t tail;
  entry_t incoming;
  logic   head_valid;
  logic   tail_valid;
  logic   pop;

  assign incoming.beat      = push_beat;
  assign incoming.meta      = push_meta;
  assign incoming.status    = push_status;
  assign incoming.l4        = push_l4;
  assign incoming.ip_length = push_ip_length;

  assign pop = head_valid && out_ready;

  // occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      tail_valid <= 1'b0;
    end else begin
      unique case ({
        head_valid, tail_valid
      })
        2'b10: begin
          head_valid <= push || !pop;
          tail_valid <= push && !pop;
        end
        2'b11: begin
          tail_valid <= !pop || push;
        end
        default: begin
          head_valid <= push;
        end
      endcase
    end
  end

  // head drives the port, the tail only fills while the head waits
  always_ff @(posedge clk) begin
    if (!head_valid || (pop && !tail_valid)) begin
      head <= incoming;
    end else if (pop) begin
      head <= tail;
    end
    if (push && (tail_valid ? pop : (head_valid && !pop))) begin
      tail <= incoming;
    end
  end

  assign out_valid     = head_valid;
  assign out_beat      = head.beat;
  assign out_meta      = head.meta;
  assign out_status    = head.status;
  assign out_l4        = head.l4;
  assign out_ip_length = head.ip_length;

endmodule
