module rpe_delay_line
  import rpe_pkg::*;
#(
    parameter int DELAY      = LAT_HEAD + LAT_LANE + 1,
    parameter int DELAY_PASS = DELAY,
    parameter int DEPTH      = 1 << $clog2((DELAY_PASS > DELAY) ? DELAY_PASS : DELAY),
    parameter int BANK_DEPTH = 64,
    parameter int ADDR_W     = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    // the value advance takes in the next cycle out of reset
    input logic advance_next,

    // delay select and its restart
    input logic pass_enable,
    input logic pass_clear,

    input  beat_t beat_in,
    output beat_t beat_out,

    // the beat that leaves next, framing and segment sums
    output logic                                  ahead_valid,
    output logic [SEGMENTS-1:0]                   ahead_sop,
    output logic [SEGMENTS-1:0]                   ahead_eop,
    output logic [SEGMENTS-1:0][SEG_COUNT_W-1:0]  ahead_count,
    output logic [SEGMENTS-1:0][     CSUM_W-1:0]  ahead_sum,

    // no valid beat written and not yet read out
    output logic empty
);

  localparam int SUM_LAG = 3;
  localparam int LONGEST = (DELAY_PASS > DELAY) ? DELAY_PASS : DELAY;
  localparam int SHORTEST = (DELAY_PASS < DELAY) ? DELAY_PASS : DELAY;
  localparam int BANK_ROWS = (DEPTH < BANK_DEPTH) ? DEPTH : BANK_DEPTH;
  localparam int BANKS = DEPTH / BANK_ROWS;
  localparam int ROW_W = $clog2(BANK_ROWS);
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int FLIGHT_W = ADDR_W + 2;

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
  if ((1 << ADDR_W) != DEPTH || DEPTH < LONGEST || SHORTEST < SUM_LAG + 3) begin : g_depth_check
    $error("rpe_delay_line: depth must be a power of two of at least the delay");
  end

  if (BANKS * BANK_ROWS != DEPTH) begin : g_bank_check
    $error("rpe_delay_line: depth must be a whole number of banks");
  end

  // the read trails the write by the delay less one entry, the registered read adds one
  logic     [ADDR_W-1:0] wr_ptr;
  logic     [ADDR_W-1:0] rd_ptr;
  logic     [ADDR_W-1:0] ahead_ptr;
  framing_t              framing_in;
  framing_t              framing_ahead;
  framing_t              framing_out;
  framing_t [ DEPTH-1:0] framing;
  logic     [BEAT_W-1:0] data_out;

  // a mode write restarts the read point at the new delay, in the cycle after the mode changed
  logic [ADDR_W-1:0] wr_next;
  logic [ADDR_W-1:0] read_lag;

  assign wr_next  = wr_ptr + ADDR_W'(advance);
  assign read_lag = pass_enable ? ADDR_W'(DELAY_PASS - 1) : ADDR_W'(DELAY - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0 - ADDR_W'(DELAY - 1);
      ahead_ptr <= '0 - ADDR_W'(DELAY - 2);
    end else if (pass_clear) begin
      wr_ptr    <= wr_next;
      rd_ptr    <= wr_next - read_lag;
      ahead_ptr <= wr_next - read_lag + 1'b1;
    end else if (advance) begin
      wr_ptr    <= wr_ptr + 1'b1;
      rd_ptr    <= rd_ptr + 1'b1;
      ahead_ptr <= ahead_ptr + 1'b1;
    end
  end

  // payload and segment sums in banks of at most BANK_ROWS words, one macro column deep each
  logic [SEGMENTS-1:0][CSUM_W-1:0]              sum;
  logic                                         sum_valid;
  logic [ADDR_W-1:0]                            sum_ptr;
  logic [BANKS-1:0][BEAT_W-1:0]                 bank_data;
  logic [BANKS-1:0][SEGMENTS-1:0][CSUM_W-1:0]   bank_sum;
  logic [BANK_W-1:0]                            data_bank_q;
  logic [BANK_W-1:0]                            sum_bank_q;

  assign sum_ptr = wr_ptr - ADDR_W'(SUM_LAG);

  // Every payload bank takes its macro enables from flip-flops of its own, loaded with what
  // advance and the write bank will be in the next cycle. A gate behind advance cannot drive the
  // 64 macro pins of a 4,096-bit bank within the cycle. Bubbles are written as well, because
  // only the framing marks a beat valid.
  logic [BANKS-1:0] data_write_q;
  logic [BANKS-1:0] data_read_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic write_after;
    logic sum_write;

    if (BANKS > 1) begin : g_select
      assign write_after = rst_n ? (wr_next[ADDR_W-1:ROW_W] == BANK_W'(b)) : (b == 0);
      assign sum_write   = (sum_ptr[ADDR_W-1:ROW_W] == BANK_W'(b));
    end else begin : g_single
      assign write_after = 1'b1;
      assign sum_write   = 1'b1;
    end

    (* keep *) always_ff @(posedge clk) begin
      if (!rst_n) begin
        data_write_q[b] <= write_after;
        data_read_q[b]  <= 1'b1;
      end else begin
        data_write_q[b] <= advance_next && write_after;
        data_read_q[b]  <= advance_next;
      end
    end

    rpe_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (data_write_q[b]),
        .wr_addr(wr_ptr[ROW_W-1:0]),
        .wr_data(beat_in.data),
        .rd_en  (data_read_q[b]),
        .rd_addr(rd_ptr[ROW_W-1:0]),
        .rd_data(bank_data[b])
    );

    rpe_ram_1r1w #(
        .WIDTH(SEGMENTS * CSUM_W),
        .DEPTH(BANK_ROWS)
    ) u_sum_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (advance && sum_valid && sum_write),
        .wr_addr(sum_ptr[ROW_W-1:0]),
        .wr_data(sum),
        .rd_en  (advance),
        .rd_addr(ahead_ptr[ROW_W-1:0]),
        .rd_data(bank_sum[b])
    );
  end

  if (BANKS > 1) begin : g_bank_read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        data_bank_q <= '0;
        sum_bank_q  <= '0;
      end else if (advance) begin
        data_bank_q <= rd_ptr[ADDR_W-1:ROW_W];
        sum_bank_q  <= ahead_ptr[ADDR_W-1:ROW_W];
      end
    end
  end else begin : g_bank_single
    assign data_bank_q = '0;
    assign sum_bank_q  = '0;
  end

  assign data_out  = bank_data[data_bank_q];
  assign ahead_sum = bank_sum[sum_bank_q];

  // framing in reset flip-flops, rewritten every unstalled cycle so bubbles clear old entries
  assign framing_in.valid   = beat_in.valid;
  assign framing_in.sop     = beat_in.sop;
  assign framing_in.eop     = beat_in.eop;
  assign framing_in.count   = beat_in.count;
  assign framing_in.mac_err = beat_in.mac_err;
  assign framing_in.port    = beat_in.port;
  assign framing_in.trunc   = beat_in.trunc;

  // A mode write clears every entry, as reset does. Entries stay valid after they are read, so a
  // longer delay would send them again. The write of the same cycle is kept.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        framing[i] <= '0;
      end
      framing_ahead <= '0;
      framing_out   <= '0;
    end else if (pass_clear) begin
      for (int i = 0; i < DEPTH; i++) begin
        framing[i].valid <= 1'b0;
      end
      if (advance) begin
        framing[wr_ptr] <= framing_in;
      end
      framing_ahead.valid <= 1'b0;
      framing_out.valid   <= 1'b0;
    end else if (advance) begin
      framing[wr_ptr] <= framing_in;
      framing_ahead   <= framing[ahead_ptr];
      framing_out     <= framing_ahead;
    end
  end

  // valid beats between the write and the output
  logic [FLIGHT_W-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (pass_clear) begin
      in_flight <= FLIGHT_W'(advance && beat_in.valid);
    end else if (advance) begin
      in_flight <= in_flight + FLIGHT_W'(beat_in.valid) - FLIGHT_W'(framing_out.valid);
    end
  end

  assign empty = (in_flight == '0) && !beat_in.valid;

  // segment sums, formed SUM_LAG cycles after their beat
  rpe_seg_sum #(
      .LAG(SUM_LAG)
  ) u_seg_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .beat_valid(beat_in.valid),
      .beat_data (beat_in.data),
      .beat_eop  (beat_in.eop),
      .beat_count(beat_in.count),
      .sum_valid (sum_valid),
      .sum       (sum)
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
