module rpe_skid_fifo
  import rpe_pkg::*;
#(
    parameter int DEPTH   = rpe_pkg::DEFAULT_SKID_DEPTH,
    parameter int ADDR_W  = $clog2(DEPTH),
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // write
    input logic                                 wr_en,
    input logic [  BEAT_W-1:0]                  wr_data,
    input logic [SEGMENTS-1:0]                  wr_sop,
    input logic [SEGMENTS-1:0]                  wr_eop,
    input logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] wr_count,
    input logic [SEGMENTS-1:0]                  wr_mac_err,
    input logic [SEGMENTS-1:0][     PORT_W-1:0] wr_port,
    input logic [SEGMENTS-1:0]                  wr_trunc,

    // truncation end on the last segment of the newest entry
    input logic close_en,
    input logic close_expired,

    // read, pop or look
    input  logic              rd_en,
    input  logic              rd_pop,
    output logic [BEAT_W-1:0] rd_data,

    // framing of the oldest entry
    output logic [SEGMENTS-1:0]                  front_sop,
    output logic [SEGMENTS-1:0]                  front_eop,
    output logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] front_count,
    output logic [SEGMENTS-1:0]                  front_mac_err,
    output logic [SEGMENTS-1:0][     PORT_W-1:0] front_port,
    output logic [SEGMENTS-1:0]                  front_trunc,
    output logic                                 front_expired,

    output logic [LEVEL_W-1:0] level,
    output logic               full
);

  localparam int LAST = SEGMENTS - 1;
  localparam logic [SEG_COUNT_W-1:0] FULL_COUNT = SEG_COUNT_W'(SEG_BYTES);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);
  localparam logic [ADDR_W-1:0] ADDR_LAST = ADDR_W'(DEPTH - 1);
  localparam logic [ADDR_W-1:0] ADDR_STEP = ADDR_W'(1);

  logic [ADDR_W-1:0] wr_ptr;
  logic [ADDR_W-1:0] rd_ptr;
  logic [ADDR_W-1:0] newest_ptr;

  logic do_pop;

  assign do_pop = rd_en && rd_pop;
  assign full   = (level == LEVEL_FULL);

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      newest_ptr <= '0;
      level      <= '0;
    end else begin
      if (wr_en) begin
        wr_ptr     <= ptr_next(wr_ptr);
        newest_ptr <= wr_ptr;
      end
      if (do_pop) begin
        rd_ptr <= ptr_next(rd_ptr);
      end
      level <= level + LEVEL_W'(wr_en) - LEVEL_W'(do_pop);
    end
  end

  // data
  rpe_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr),
      .rd_data(rd_data)
  );

  // framing, kept in flip-flops so that a closing end can be set in place
  logic [DEPTH-1:0][SEGMENTS-1:0]                  sop_q;
  logic [DEPTH-1:0][SEGMENTS-1:0]                  eop_q;
  logic [DEPTH-1:0][SEGMENTS-1:0][SEG_COUNT_W-1:0] count_q;
  logic [DEPTH-1:0][SEGMENTS-1:0]                  mac_err_q;
  logic [DEPTH-1:0][SEGMENTS-1:0][     PORT_W-1:0] port_q;
  logic [DEPTH-1:0][SEGMENTS-1:0]                  trunc_q;
  logic [DEPTH-1:0]                                expired_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sop_q     <= '0;
      eop_q     <= '0;
      count_q   <= '0;
      mac_err_q <= '0;
      port_q    <= '0;
      trunc_q   <= '0;
      expired_q <= '0;
    end else begin
      if (wr_en) begin
        sop_q[wr_ptr]     <= wr_sop;
        eop_q[wr_ptr]     <= wr_eop;
        count_q[wr_ptr]   <= wr_count;
        mac_err_q[wr_ptr] <= wr_mac_err;
        port_q[wr_ptr]    <= wr_port;
        trunc_q[wr_ptr]   <= wr_trunc;
        expired_q[wr_ptr] <= 1'b0;
      end
      // the newest entry of an open packet always ends in its last segment
      if (close_en) begin
        eop_q[newest_ptr][LAST]     <= 1'b1;
        trunc_q[newest_ptr][LAST]   <= 1'b1;
        count_q[newest_ptr][LAST]   <= FULL_COUNT;
        mac_err_q[newest_ptr][LAST] <= 1'b0;
        expired_q[newest_ptr]       <= close_expired;
      end
    end
  end

  assign front_sop     = sop_q[rd_ptr];
  assign front_eop     = eop_q[rd_ptr];
  assign front_count   = count_q[rd_ptr];
  assign front_mac_err = mac_err_q[rd_ptr];
  assign front_port    = port_q[rd_ptr];
  assign front_trunc   = trunc_q[rd_ptr];
  assign front_expired = expired_q[rd_ptr];

  function automatic logic [ADDR_W-1:0] ptr_next(input logic [ADDR_W-1:0] ptr);
    if (ptr == ADDR_LAST) begin
      return '0;
    end
    return ptr + ADDR_STEP;
  endfunction

endmodule
