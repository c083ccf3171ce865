module rpe_lane_delay
  import rpe_pkg::*;
#(
    parameter int DELAY     = LATENCY2 - LATENCY,
    parameter int TAP_DELAY = DELAY
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic pass_enable,
    input logic pass_clear,

    rpe_lane_out_if.sink   lane_in,
    rpe_report_if.sink     report_in,
    rpe_lane_out_if.source lane_out,
    rpe_report_if.lane     report_out,

    // head lane output TAP_DELAY unstalled cycles after the lane gave it
    output lane_out_t tap
);

  localparam int SECTIONS = 2;
  // sections up to this many cycles are register chains, because a ring of a few words still
  // takes a whole row of macro columns
  localparam int CHAIN_SPAN_MAX = 4;

  if (TAP_DELAY < 0 || TAP_DELAY > DELAY) begin : g_tap_check
    $error("rpe_lane_delay: the tap must lie inside the delay");
  end

  // the report repeats the lane output's valid bit and status, so only its trail is kept
  typedef struct packed {
    lane_out_t out;
    trail_t    trail;
  } entry_t;

  function automatic int section_delay(int section);
    return (section == 0) ? TAP_DELAY : DELAY - TAP_DELAY;
  endfunction

  entry_t [SECTIONS:0] chain;

  always_comb begin
    chain[0].out              = lane_in.out;
    chain[0].out.valid        = lane_in.out.valid && pass_enable;
    chain[0].trail.node_valid = report_in.report.node_valid;
    chain[0].trail.node_trail = report_in.report.node_trail;
    chain[0].trail.par        = report_in.report.par;
  end

  // two sections in series, the first ending at the tap
  for (genvar section = 0; section < SECTIONS; section++) begin : g_section
    localparam int SPAN = section_delay(section);

    if (SPAN == 0) begin : g_wire
      assign chain[section+1] = chain[section];

    end else if (SPAN <= CHAIN_SPAN_MAX) begin : g_chain
      logic   [SPAN-1:0] valid_q;
      entry_t [SPAN-1:0] entry_q;

      always_ff @(posedge clk) begin
        if (!rst_n || pass_clear) begin
          valid_q <= '0;
        end else if (advance) begin
          valid_q[0] <= chain[section].out.valid;
          for (int stage = 1; stage < SPAN; stage++) begin
            valid_q[stage] <= valid_q[stage-1];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (advance) begin
          entry_q[0] <= chain[section];
          for (int stage = 1; stage < SPAN; stage++) begin
            entry_q[stage] <= entry_q[stage-1];
          end
        end
      end

      always_comb begin
        chain[section+1]           = entry_q[SPAN-1];
        chain[section+1].out.valid = valid_q[SPAN-1];
      end

    end else begin : g_ring
      localparam int ROWS = 1 << $clog2(SPAN);
      localparam int ROW_W = $clog2(ROWS);

      logic   [ROW_W-1:0] wr_row;
      logic   [ROW_W-1:0] rd_row;
      logic   [ ROWS-1:0] valid_ring;
      logic               valid_q;
      entry_t             entry_read;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          wr_row <= '0;
        end else if (advance) begin
          wr_row <= wr_row + 1'b1;
        end
      end

      // the registered read adds the last cycle of the span
      assign rd_row = wr_row - ROW_W'(SPAN - 1);

      rpe_ram_1r1w #(
          .WIDTH($bits(entry_t)),
          .DEPTH(ROWS)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (advance && chain[section].out.valid),
          .wr_addr(wr_row),
          .wr_data(chain[section]),
          .rd_en  (advance),
          .rd_addr(rd_row),
          .rd_data(entry_read)
      );

      // valid bits in reset flip-flops, so no stale word leaves after reset or a mode write
      always_ff @(posedge clk) begin
        if (!rst_n || pass_clear) begin
          valid_ring <= '0;
          valid_q    <= 1'b0;
        end else if (advance) begin
          valid_ring[wr_row] <= chain[section].out.valid;
          valid_q            <= valid_ring[rd_row];
        end
      end

      always_comb begin
        chain[section+1]           = entry_read;
        chain[section+1].out.valid = valid_q;
      end
    end
  end

  assign tap = chain[1].out;

  // the second pass off passes the lane output through untouched
  always_comb begin
    if (pass_enable) begin
      lane_out.out                 = chain[SECTIONS].out;
      report_out.report.valid      = chain[SECTIONS].out.valid;
      report_out.report.status     = chain[SECTIONS].out.status;
      report_out.report.node_valid = chain[SECTIONS].trail.node_valid;
      report_out.report.node_trail = chain[SECTIONS].trail.node_trail;
      report_out.report.par        = chain[SECTIONS].trail.par;
    end else begin
      lane_out.out      = lane_in.out;
      report_out.report = report_in.report;
    end
  end

endmodule
