module rpe_head_capture
  import rpe_pkg::*;
#(
    parameter int LEVEL_W = $clog2(rpe_pkg::DEFAULT_SKID_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // fifo status and oldest entry
    input logic [ LEVEL_W-1:0]                  level,
    input logic                                 open,
    input logic [SEGMENTS-1:0]                  front_sop,
    input logic [SEGMENTS-1:0]                  front_eop,
    input logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] front_count,
    input logic [SEGMENTS-1:0]                  front_mac_err,
    input logic [SEGMENTS-1:0][     PORT_W-1:0] front_port,
    input logic [SEGMENTS-1:0]                  front_trunc,
    input logic                                 front_expired,

    // fifo read
    output logic              rd_en,
    output logic              rd_pop,
    output logic              look_ahead,
    input  logic [BEAT_W-1:0] rd_data,

    // delay line entry and admission
    output beat_t                beat,
    output logic  [SEGMENTS-1:0] admit,
    input  logic                 epoch_active,

    // root lookup, one cycle after admission
    output logic        [SEGMENTS-1:0][PORT_W-1:0] lookup_port,
    output logic                                   lookup_epoch,
    input  logic        [SEGMENTS-1:0]             root_hit,
    input  root_entry_t [SEGMENTS-1:0]             root_entry,
    input  logic                                   root_parity_err,

    input logic [ROOT_IDX_W-1:0] root_par_index,

    // deep capture entry of a head with the full window flag, one capture per pair of segments
    output logic [PASS_LANES-1:0]                 deep_allocate,
    input  logic [PASS_LANES-1:0][DEEP_IDX_W-1:0] deep_index,

    output head_t [SEGMENTS-1:0] head,
    output logic                 busy
);

  localparam int SEG_W = SEG_BYTES * 8;
  localparam int LAST = SEGMENTS - 1;
  localparam logic [WIN_LEN_W-1:0] SEG_LEN = WIN_LEN_W'(SEG_BYTES);
  localparam logic [WIN_LEN_W-1:0] WINDOW_LEN = WIN_LEN_W'(WINDOW_BYTES);
  localparam logic [LEVEL_W-1:0] LEVEL_ONE = LEVEL_W'(1);

  // read choice
  logic                                 front_held;
  logic                                 read_pop;
  logic                                 read_look;

  logic                                 p1_pop;
  logic [SEGMENTS-1:0]                  p1_sop;
  logic [SEGMENTS-1:0]                  p1_eop;
  logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] p1_count;
  logic [SEGMENTS-1:0]                  p1_mac_err;
  logic [SEGMENTS-1:0][     PORT_W-1:0] p1_port;
  logic [SEGMENTS-1:0]                  p1_trunc;
  logic                                 p1_expired;

  // the newest entry of an open packet waits for the beat behind it
  assign front_held = open && (level == LEVEL_ONE);

  // a continuing start in the last segment needs the next beat in the next cycle
  assign look_ahead = p1_pop && p1_sop[LAST] && !p1_eop[LAST];

  assign read_pop = (level != '0) && !front_held;
  assign read_look = look_ahead && front_held;

  assign rd_en = advance && (read_pop || read_look);
  assign rd_pop = read_pop;

  // read cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_pop <= 1'b0;
    end else if (advance) begin
      p1_pop     <= read_pop;
      p1_sop     <= front_sop;
      p1_eop     <= front_eop;
      p1_count   <= front_count;
      p1_mac_err <= front_mac_err;
      p1_port    <= front_port;
      p1_trunc   <= front_trunc;
      p1_expired <= front_expired;
    end
  end

  // admission cycle, the start beat enters the delay line
  always_comb begin
    beat = '0;
    beat.valid = p1_pop;
    beat.data = rd_data;
    if (p1_pop) begin
      beat.sop     = p1_sop;
      beat.eop     = p1_eop;
      beat.count   = p1_count;
      beat.mac_err = p1_mac_err;
      beat.port    = p1_port;
      beat.trunc   = p1_trunc;
    end
  end

  assign admit = (advance && p1_pop) ? p1_sop : '0;

  // window extent from the start beat, starts in the last segment finish with the next beat
  logic [SEGMENTS-1:0]                start_valid;
  logic [SEGMENTS-1:0][WIN_LEN_W-1:0] start_len;
  logic [SEGMENTS-1:0]                start_end;
  logic [SEGMENTS-1:0]                start_trunc;
  logic [SEGMENTS-1:0]                start_mac_err;
  logic                               start_gap;

  always_comb begin
    start_valid = p1_pop ? p1_sop : '0;

    for (int s = 0; s < LAST; s++) begin
      if (p1_eop[s]) begin
        start_len[s]     = WIN_LEN_W'(p1_count[s]);
        start_end[s]     = 1'b1;
        start_trunc[s]   = p1_trunc[s];
        start_mac_err[s] = p1_mac_err[s];
      end else if (p1_eop[s+1]) begin
        start_len[s]     = SEG_LEN + WIN_LEN_W'(p1_count[s+1]);
        start_end[s]     = 1'b1;
        start_trunc[s]   = p1_trunc[s+1];
        start_mac_err[s] = p1_mac_err[s+1];
      end else begin
        start_len[s]     = WINDOW_LEN;
        start_end[s]     = 1'b0;
        start_trunc[s]   = 1'b0;
        start_mac_err[s] = 1'b0;
      end
    end

    start_len[LAST]     = WIN_LEN_W'(p1_count[LAST]);
    start_end[LAST]     = p1_eop[LAST];
    start_trunc[LAST]   = p1_trunc[LAST];
    start_mac_err[LAST] = p1_mac_err[LAST];
    start_gap           = p1_expired;
  end

  logic [SEGMENTS-1:0]                p2_valid;
  logic [  BEAT_W-1:0]                p2_data;
  logic [SEGMENTS-1:0][WIN_LEN_W-1:0] p2_len;
  logic [SEGMENTS-1:0]                p2_end;
  logic [SEGMENTS-1:0]                p2_trunc;
  logic [SEGMENTS-1:0]                p2_mac_err;
  logic [SEGMENTS-1:0][   PORT_W-1:0] p2_port;
  logic                               p2_gap;
  logic                               p2_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= '0;
    end else if (advance) begin
      p2_valid   <= start_valid;
      p2_data    <= rd_data;
      p2_len     <= start_len;
      p2_end     <= start_end;
      p2_trunc   <= start_trunc;
      p2_mac_err <= start_mac_err;
      p2_port    <= p1_port;
      p2_gap     <= start_gap;
      p2_epoch   <= epoch_active;
    end
  end

  // lookup cycle, the next beat of a start in the last segment is on the read data
  logic [SEGMENTS-1:0][WIN_LEN_W-1:0] win_len;
  logic [SEGMENTS-1:0]                win_end;
  logic [SEGMENTS-1:0]                win_trunc;
  logic [SEGMENTS-1:0]                win_mac_err;
  logic [SEGMENTS-1:0]                win_gap;
  logic [SEGMENTS-1:0][ WINDOW_W-1:0] win_raw;
  logic [SEGMENTS-1:0][ WINDOW_W-1:0] win_data;

  always_comb begin
    for (int s = 0; s < LAST; s++) begin
      win_len[s]     = p2_len[s];
      win_end[s]     = p2_end[s];
      win_trunc[s]   = p2_trunc[s];
      win_mac_err[s] = p2_mac_err[s];
      win_gap[s]     = 1'b0;
      win_raw[s]     = p2_data[s*SEG_W+:WINDOW_W];
    end

    // a start beat released by the hold wait keeps only its last segment
    win_gap[LAST] = p2_gap;
    if (p2_end[LAST]) begin
      win_len[LAST]     = p2_len[LAST];
      win_end[LAST]     = 1'b1;
      win_trunc[LAST]   = p2_trunc[LAST];
      win_mac_err[LAST] = p2_mac_err[LAST];
    end else if (p1_eop[0]) begin
      win_len[LAST]     = SEG_LEN + WIN_LEN_W'(p1_count[0]);
      win_end[LAST]     = 1'b1;
      win_trunc[LAST]   = p1_trunc[0];
      win_mac_err[LAST] = p1_mac_err[0];
    end else begin
      win_len[LAST]     = WINDOW_LEN;
      win_end[LAST]     = 1'b0;
      win_trunc[LAST]   = 1'b0;
      win_mac_err[LAST] = 1'b0;
    end
    win_raw[LAST] = {rd_data[SEG_W-1:0], p2_data[BEAT_W-1:LAST*SEG_W]};

    // bytes past the end read as zero
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int b = 0; b < WINDOW_BYTES; b++) begin
        win_data[s][b*8+:8] = (b < int'(win_len[s])) ? win_raw[s][b*8+:8] : 8'h00;
      end
    end
  end

  assign lookup_port  = p2_port;
  assign lookup_epoch = p2_epoch;

  // at most one head of a pair has the full flag, because a packet starting in the odd segment
  // ends the one in the even segment within the beat
  always_comb begin
    for (int p = 0; p < PASS_LANES; p++) begin
      deep_allocate[p] = (p2_valid[2*p+:2] & ~win_end[2*p+:2]) != '0;
    end
  end

  // head register, two cycles after admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        head[s].valid <= 1'b0;
      end
    end else if (advance) begin
      for (int s = 0; s < SEGMENTS; s++) begin
        head[s].valid           <= p2_valid[s];
        head[s].window          <= win_data[s];
        head[s].win_len         <= win_len[s];
        head[s].whole           <= win_end[s] && !win_trunc[s];
        head[s].full            <= !win_end[s];
        head[s].trunc           <= win_end[s] && win_trunc[s];
        head[s].gap             <= win_gap[s];
        head[s].mac_err         <= win_end[s] && win_mac_err[s];
        head[s].port            <= p2_port[s];
        head[s].epoch           <= p2_epoch;
        head[s].root_hit        <= root_hit[s];
        head[s].root_parity_err <= root_parity_err;
        head[s].root_par_index  <= root_par_index;
        head[s].root            <= root_entry[s];
        head[s].deep_index      <= deep_index[s/2];
      end
    end
  end

  logic [SEGMENTS-1:0] head_valid;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      head_valid[s] = head[s].valid;
    end
  end

  assign busy = p1_pop || (p2_valid != '0) || (head_valid != '0);

endmodule
