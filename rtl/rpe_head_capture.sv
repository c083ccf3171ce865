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

    // deep capture entry of a head with the full window flag
    output logic                  deep_allocate,
    input  logic [DEEP_IDX_W-1:0] deep_index,

    output head_t [SEGMENTS-1:0] head,
    output logic                 busy
);

  localparam int SEG_W = SEG_BYTES * 8;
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

  // a continuing segment 1 start needs the next beat in the next cycle
  assign look_ahead = p1_pop && p1_sop[1] && !p1_eop[1];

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

  // window extent from the start beat, segment 1 starts finish with the next beat
  logic [SEGMENTS-1:0]                start_valid;
  logic [SEGMENTS-1:0][WIN_LEN_W-1:0] start_len;
  logic [SEGMENTS-1:0]                start_end;
  logic [SEGMENTS-1:0]                start_trunc;
  logic [SEGMENTS-1:0]                start_mac_err;
  logic                               start_gap;

  always_comb begin
    start_valid = p1_pop ? p1_sop : '0;

    if (p1_eop[0]) begin
      start_len[0]     = WIN_LEN_W'(p1_count[0]);
      start_end[0]     = 1'b1;
      start_trunc[0]   = p1_trunc[0];
      start_mac_err[0] = p1_mac_err[0];
    end else if (p1_eop[1]) begin
      start_len[0]     = SEG_LEN + WIN_LEN_W'(p1_count[1]);
      start_end[0]     = 1'b1;
      start_trunc[0]   = p1_trunc[1];
      start_mac_err[0] = p1_mac_err[1];
    end else begin
      start_len[0]     = WINDOW_LEN;
      start_end[0]     = 1'b0;
      start_trunc[0]   = 1'b0;
      start_mac_err[0] = 1'b0;
    end

    start_len[1]     = WIN_LEN_W'(p1_count[1]);
    start_end[1]     = p1_eop[1];
    start_trunc[1]   = p1_trunc[1];
    start_mac_err[1] = p1_mac_err[1];
    start_gap        = p1_expired;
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

  // lookup cycle, the next beat of a segment 1 start is on the read data
  logic [SEGMENTS-1:0][WIN_LEN_W-1:0] win_len;
  logic [SEGMENTS-1:0]                win_end;
  logic [SEGMENTS-1:0]                win_trunc;
  logic [SEGMENTS-1:0]                win_mac_err;
  logic [SEGMENTS-1:0]                win_gap;
  logic [SEGMENTS-1:0][ WINDOW_W-1:0] win_raw;
  logic [SEGMENTS-1:0][ WINDOW_W-1:0] win_data;

  always_comb begin
    win_len[0]     = p2_len[0];
    win_end[0]     = p2_end[0];
    win_trunc[0]   = p2_trunc[0];
    win_mac_err[0] = p2_mac_err[0];
    win_gap[0]     = 1'b0;
    win_raw[0]     = p2_data;

    // a start beat released by the hold wait keeps only its segment 1
    win_gap[1]     = p2_gap;
    if (p2_end[1]) begin
      win_len[1]     = p2_len[1];
      win_end[1]     = 1'b1;
      win_trunc[1]   = p2_trunc[1];
      win_mac_err[1] = p2_mac_err[1];
    end else if (p1_eop[0]) begin
      win_len[1]     = SEG_LEN + WIN_LEN_W'(p1_count[0]);
      win_end[1]     = 1'b1;
      win_trunc[1]   = p1_trunc[0];
      win_mac_err[1] = p1_mac_err[0];
    end else begin
      win_len[1]     = WINDOW_LEN;
      win_end[1]     = 1'b0;
      win_trunc[1]   = 1'b0;
      win_mac_err[1] = 1'b0;
    end
    win_raw[1] = {rd_data[SEG_W-1:0], p2_data[BEAT_W-1:SEG_W]};

    // bytes past the end read as zero
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int b = 0; b < WINDOW_BYTES; b++) begin
        win_data[s][b*8+:8] = (b < int'(win_len[s])) ? win_raw[s][b*8+:8] : 8'h00;
      end
    end
  end

  assign lookup_port  = p2_port;
  assign lookup_epoch = p2_epoch;

  // at most one head of a beat has the full flag, because a packet starting in segment 1 ends
  // the one in segment 0 within the beat
  assign deep_allocate = (p2_valid & ~win_end) != '0;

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
        head[s].deep_index      <= deep_index;
      end
    end
  end

  assign busy = p1_pop || (p2_valid != '0) || head[0].valid || head[1].valid;

endmodule
