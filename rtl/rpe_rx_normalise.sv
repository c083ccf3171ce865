module rpe_rx_normalise
  import rpe_pkg::*;
#(
    parameter int HOLD_WAIT = rpe_pkg::DEFAULT_HOLD_WAIT
) (
    input logic clk,
    input logic rst_n,

    // receive port
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic [              BEAT_W-1:0] s_axis_tdata,
    input  logic [            SEGMENTS-1:0] s_axis_tsop,
    input  logic [            SEGMENTS-1:0] s_axis_teop,
    input  logic [SEGMENTS*SEG_COUNT_W-1:0] s_axis_tcount,
    input  logic [            SEGMENTS-1:0] s_axis_terr,
    input  logic [     SEGMENTS*PORT_W-1:0] s_axis_tport,

    input logic fifo_full,

    // fifo write
    output logic                                 wr_en,
    output logic [  BEAT_W-1:0]                  wr_data,
    output logic [SEGMENTS-1:0]                  wr_sop,
    output logic [SEGMENTS-1:0]                  wr_eop,
    output logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] wr_count,
    output logic [SEGMENTS-1:0]                  wr_mac_err,
    output logic [SEGMENTS-1:0][     PORT_W-1:0] wr_port,
    output logic [SEGMENTS-1:0]                  wr_trunc,

    // truncation end on the newest entry
    output logic close_en,
    output logic close_expired,

    output logic open,
    output logic idle,

    output logic [31:0] rx_dropped,
    output logic [31:0] rx_truncated,
    output logic [31:0] rx_stray
);

  localparam int TIMER_W = $clog2(HOLD_WAIT + 1);
  localparam logic [SEG_COUNT_W-1:0] FULL_COUNT = SEG_COUNT_W'(SEG_BYTES);
  localparam logic [TIMER_W-1:0] TIMER_EXPIRE = TIMER_W'(HOLD_WAIT);
  localparam logic [TIMER_W-1:0] TIMER_START = TIMER_W'(1);
  localparam int ADD_W = $clog2(SEGMENTS + 1);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_OPEN,
    RX_DROP
  } rx_state_e;

  // input register
  logic                                 in_valid;
  logic [  BEAT_W-1:0]                  in_data;
  logic [SEGMENTS-1:0]                  in_sop;
  logic [SEGMENTS-1:0]                  in_eop;
  logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] in_count;
  logic [SEGMENTS-1:0]                  in_err;
  logic [SEGMENTS-1:0][     PORT_W-1:0] in_port;

  logic                                 tready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
      in_valid <= 1'b0;
    end else begin
      tready_q <= 1'b1;
      in_valid <= s_axis_tvalid && tready_q;
    end
  end

  always_ff @(posedge clk) begin
    in_data  <= s_axis_tdata;
    in_sop   <= s_axis_tsop;
    in_eop   <= s_axis_teop;
    in_count <= s_axis_tcount;
    in_err   <= s_axis_terr;
    in_port  <= s_axis_tport;
  end

  // low in every cycle with rst_n low, not only from the next edge on
  assign s_axis_tready = tready_q && rst_n;

  // segment walk
  rx_state_e state_q;
  rx_state_e state_end;
  rx_state_e state_d;

  logic [SEGMENTS-1:0] seg_belongs;
  logic [SEGMENTS-1:0] seg_kept;
  logic [SEGMENTS-1:0] seg_start;
  logic [SEGMENTS-1:0] seg_sop;
  logic [SEGMENTS-1:0] seg_eop;
  logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] seg_count;
  logic [SEGMENTS-1:0] seg_err;
  logic [SEGMENTS-1:0][PORT_W-1:0] seg_port;
  logic [SEGMENTS-1:0] seg_trunc;
  logic close_previous;
  logic [ADD_W-1:0] walk_truncated;

  always_comb begin
    state_end = state_q;
    seg_belongs = '0;
    seg_kept = '0;
    seg_start = '0;
    seg_sop = '0;
    seg_eop = '0;
    seg_count = '0;
    seg_err = '0;
    seg_port = '0;
    seg_trunc = '0;
    close_previous = 1'b0;
    walk_truncated = '0;

    for (int s = 0; s < SEGMENTS; s++) begin
      if (in_sop[s]) begin
        // a start ends the open packet at its last segment
        if (state_end == RX_OPEN) begin
          walk_truncated = walk_truncated + ADD_W'(1);
          if (s == 0) begin
            close_previous = 1'b1;
          end else begin
            seg_eop[s-1]   = 1'b1;
            seg_trunc[s-1] = 1'b1;
            seg_count[s-1] = FULL_COUNT;
            seg_err[s-1]   = 1'b0;
          end
        end
        seg_belongs[s] = 1'b1;
        seg_kept[s]    = 1'b1;
        seg_start[s]   = 1'b1;
        seg_sop[s]     = 1'b1;
        seg_port[s]    = in_port[s];
        if (in_eop[s]) begin
          seg_eop[s]   = 1'b1;
          seg_count[s] = normalised_count(in_count[s]);
          seg_err[s]   = in_err[s];
          state_end    = RX_IDLE;
        end else begin
          state_end = RX_OPEN;
        end
      end else if (state_end != RX_IDLE) begin
        seg_belongs[s] = 1'b1;
        seg_kept[s]    = (state_end == RX_OPEN);
        if (in_eop[s]) begin
          if (state_end == RX_OPEN) begin
            seg_eop[s]   = 1'b1;
            seg_count[s] = normalised_count(in_count[s]);
            seg_err[s]   = in_err[s];
          end
          state_end = RX_IDLE;
        end
      end
    end
  end

  // beat outcome
  logic               beat_stray;
  logic               beat_write;
  logic               beat_full_drop;
  logic               hold_expire;
  logic [  ADD_W-1:0] add_dropped;
  logic [  ADD_W-1:0] add_truncated;
  logic               add_stray;

  logic [TIMER_W-1:0] timer_q;

  assign beat_stray = in_valid && (seg_belongs == '0);
  assign beat_write = in_valid && (seg_kept != '0);
  assign beat_full_drop = beat_write && fifo_full;
  assign hold_expire = !in_valid && (state_q == RX_OPEN) && (timer_q == TIMER_EXPIRE);

  always_comb begin
    state_d = state_q;
    wr_en = 1'b0;
    close_en = 1'b0;
    close_expired = 1'b0;
    add_dropped = '0;
    add_truncated = '0;
    add_stray = 1'b0;

    if (beat_stray) begin
      add_stray = 1'b1;
    end else if (beat_full_drop) begin
      // the open packet ends at its last written segment, new starts are lost
      close_en = (state_q == RX_OPEN);
      add_truncated = ADD_W'(state_q == RX_OPEN);
      for (int s = 0; s < SEGMENTS; s++) begin
        add_dropped = add_dropped + ADD_W'(seg_start[s]);
      end
      state_d = (state_end == RX_IDLE) ? RX_IDLE : RX_DROP;
    end else if (beat_write) begin
      wr_en = 1'b1;
      close_en = close_previous;
      add_truncated = walk_truncated;
      state_d = state_end;
    end else if (in_valid) begin
      state_d = state_end;
    end else if (hold_expire) begin
      close_en = 1'b1;
      close_expired = 1'b1;
      add_truncated = ADD_W'(1);
      state_d = RX_DROP;
    end
  end

  assign wr_data    = in_data;
  assign wr_sop     = seg_sop;
  assign wr_eop     = seg_eop;
  assign wr_count   = seg_count;
  assign wr_mac_err = seg_err;
  assign wr_port    = seg_port;
  assign wr_trunc   = seg_trunc;

  assign open       = (state_q == RX_OPEN);

  // no packet open or being dropped, and no beat waiting in the input register
  assign idle       = (state_q == RX_IDLE) && !in_valid;

  // state and hold timer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      timer_q <= '0;
    end else begin
      state_q <= state_d;
      if (wr_en && (state_d == RX_OPEN)) begin
        timer_q <= TIMER_START;
      end else if (state_q == RX_OPEN && !in_valid && timer_q != TIMER_EXPIRE) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // receive counters, increments registered to keep the rules off the adders
  logic [ADD_W-1:0] add_dropped_q;
  logic [ADD_W-1:0] add_truncated_q;
  logic       add_stray_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_dropped_q   <= '0;
      add_truncated_q <= '0;
      add_stray_q     <= 1'b0;
      rx_dropped      <= '0;
      rx_truncated    <= '0;
      rx_stray        <= '0;
    end else begin
      add_dropped_q   <= add_dropped;
      add_truncated_q <= add_truncated;
      add_stray_q     <= add_stray;
      rx_dropped      <= rx_dropped + 32'(add_dropped_q);
      rx_truncated    <= rx_truncated + 32'(add_truncated_q);
      rx_stray        <= rx_stray + 32'(add_stray_q);
    end
  end

  function automatic logic [SEG_COUNT_W-1:0] normalised_count(input logic [SEG_COUNT_W-1:0] count);
    if (count == '0 || count > FULL_COUNT) begin
      return FULL_COUNT;
    end
    return count;
  endfunction

endmodule
