module rpe_delay_line
  import rpe_pkg::*;
#(
    parameter int DELAY  = LAT_HEAD + LAT_LANE + 1,
    parameter int DEPTH  = 1 << $clog2(DELAY),
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input  beat_t beat_in,
    output beat_t beat_out,

    // the beat that leaves next, framing and segment sums
    output logic                                  ahead_valid,
    output logic [SEGMENTS-1:0]                   ahead_sop,
    output logic [SEGMENTS-1:0]                   ahead_eop,
    output logic [SEGMENTS-1:0][SEG_COUNT_W-1:0]  ahead_count,
    output logic [SEGMENTS-1:0][     CSUM_W-1:0]  ahead_sum
);

  localparam int SUM_LAG = 3;

  typedef struct packed {
    logic                                 valid;
    logic [SEGMENTS-1:0]                  sop;
    logic [SEGMENTS-1:0]                  eop;
    logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] count;
    logic [SEGMENTS-1:0]                  mac_err;
    logic [SEGMENTS-1:0][PORT_W-1:0]      port;
    logic [SEGMENTS-1:0]                  trunc;
  } framing_t;

  // the sums are written SUM_LAG cycles after their beat and read one entry ahead of it
  if ((1 << ADDR_W) != DEPTH || DEPTH < DELAY || DELAY < SUM_LAG + 3) begin : g_depth_check
    $error("rpe_delay_line: depth must be a power of two of at least the delay");
  end

  // the read trails the write by DELAY - 1 entries, the registered read adds one
  localparam logic [ADDR_W-1:0] READ_START = ADDR_W'(DEPTH - (DELAY - 1));

  logic     [ADDR_W-1:0] wr_ptr;
  logic     [ADDR_W-1:0] rd_ptr;
  logic     [ADDR_W-1:0] ahead_ptr;
  framing_t              framing_in;
  framing_t              framing_ahead;
  framing_t              framing_out;
  framing_t [ DEPTH-1:0] framing;
  logic     [BEAT_W-1:0] data_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= READ_START;
      ahead_ptr <= READ_START + 1'b1;
    end else if (advance) begin
      wr_ptr    <= wr_ptr + 1'b1;
      rd_ptr    <= rd_ptr + 1'b1;
      ahead_ptr <= ahead_ptr + 1'b1;
    end
  end

  // payload, written only for valid beats
  rpe_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (advance && beat_in.valid),
      .wr_addr(wr_ptr),
      .wr_data(beat_in.data),
      .rd_en  (advance),
      .rd_addr(rd_ptr),
      .rd_data(data_out)
  );

  // framing in reset flip-flops, rewritten every unstalled cycle so bubbles clear old entries
  assign framing_in.valid   = beat_in.valid;
  assign framing_in.sop     = beat_in.sop;
  assign framing_in.eop     = beat_in.eop;
  assign framing_in.count   = beat_in.count;
  assign framing_in.mac_err = beat_in.mac_err;
  assign framing_in.port    = beat_in.port;
  assign framing_in.trunc   = beat_in.trunc;

  // framing one beat ahead of the output, for the checksum running sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framing       <= '0;
      framing_ahead <= '0;
      framing_out   <= '0;
    end else if (advance) begin
      framing[wr_ptr] <= framing_in;
      framing_ahead   <= framing[ahead_ptr];
      framing_out     <= framing_ahead;
    end
  end

  // segment sums, written at their beat's address once formed
  logic                            sum_valid;
  logic [SEGMENTS-1:0][CSUM_W-1:0] sum;

  rpe_seg_sum #(
      .LAG(SUM_LAG)
  ) u_seg_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .beat_valid(beat_in.valid),
      .beat_data (beat_in.data),
      .beat_eop  (beat_in.eop),
      .beat_count(beat_in.count),
      .sum_valid(sum_valid),
      .sum      (sum)
  );

  rpe_ram_1r1w #(
      .WIDTH(SEGMENTS * CSUM_W),
      .DEPTH(DEPTH)
  ) u_sum_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (advance && sum_valid),
      .wr_addr(wr_ptr - ADDR_W'(SUM_LAG)),
      .wr_data(sum),
      .rd_en  (advance),
      .rd_addr(ahead_ptr),
      .rd_data(ahead_sum)
  );

  assign ahead_valid = framing_ahead.valid;
  assign ahead_sop   = framing_ahead.sop;
  assign ahead_eop   = framing_ahead.eop;
  assign ahead_count = framing_ahead.count;

  assign beat_out.valid   = framing_out.valid;
  assign beat_out.data    = data_out;
  assign beat_out.sop     = framing_out.sop;
  assign beat_out.eop     = framing_out.eop;
  assign beat_out.count   = framing_out.count;
  assign beat_out.mac_err = framing_out.mac_err;
  assign beat_out.port    = framing_out.port;
  assign beat_out.trunc   = framing_out.trunc;

endmodule
