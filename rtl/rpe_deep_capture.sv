module rpe_deep_capture
  import rpe_pkg::*;
#(
    parameter int HOLD_WAIT = rpe_pkg::DEFAULT_HOLD_WAIT,
    parameter int PAIR      = 0
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    // beat leaving the fifo, of which this capture keeps the packets starting in segments 2 * PAIR
    // and 2 * PAIR + 1
    input logic                                 beat_valid,
    input logic [  BEAT_W-1:0]                  beat_data,
    input logic [SEGMENTS-1:0]                  beat_sop,
    input logic [SEGMENTS-1:0]                  beat_eop,
    input logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] beat_count,
    input logic [SEGMENTS-1:0]                  beat_trunc,

    // a head with the full window flag takes next_index in an advancing cycle
    input  logic                  allocate,
    output logic [DEEP_IDX_W-1:0] next_index,

    rpe_deep_if.capture deep
);

  localparam int SEG_W = SEG_BYTES * 8;
  localparam int LAST = SEGMENTS - 1;
  localparam int POSITION_W = 3;
  localparam logic [POSITION_W-1:0] POSITION_A = POSITION_W'(2);
  localparam logic [POSITION_W-1:0] POSITION_B = POSITION_W'(3);
  localparam logic [POSITION_W-1:0] POSITION_PAST = POSITION_W'(4);
  localparam logic [POSITION_W-1:0] POSITION_STEP = POSITION_W'(1);
  localparam logic [DEEP_IDX_W-1:0] INDEX_LAST = DEEP_IDX_W'(DEEP_ENTRIES - 1);
  localparam logic [DEEP_IDX_W-1:0] INDEX_STEP = DEEP_IDX_W'(1);
  localparam logic [DEEP_LEN_W-1:0] SEG_LEN = DEEP_LEN_W'(SEG_BYTES);
  localparam int LIVE_CYCLES = LAT_HEAD + LAT_WALK + pass_wait(HOLD_WAIT);

  // only the packets of a pair below the last pair can have deep segments in their own start beat
  localparam bit EARLY = (2 * PAIR + 2 <= LAST);

  // sizing
  // a head with the full window flag belongs to a packet of at least three segments and the fifo
  // releases one beat per cycle. With two segments per beat DEEP_ENTRIES allocations span at least
  // 3 * DEEP_ENTRIES / 2 cycles, and with four a pair allocates at most once per beat. An entry
  // must not come round again while its packet can still be read.
  if ((SEGMENTS == 2) ? (3 * DEEP_ENTRIES < 2 * LIVE_CYCLES) : (DEEP_ENTRIES < LIVE_CYCLES))
  begin : g_entries_check
    $error("rpe_deep_capture: DEEP_ENTRIES does not cover the cycles an entry is live");
  end

  if (PAIR < 0 || PAIR >= PASS_LANES) begin : g_pair_check
    $error("rpe_deep_capture: PAIR names no pair of segments");
  end

  if (DEEP_BYTES != 2 * SEG_BYTES) begin : g_bytes_check
    $error("rpe_deep_capture: the deep bytes must be two segments");
  end

  // segment position in the open packet of this pair
  // each segment looks back for the last start in the beat, so that no chain of increments runs
  // across four segments
  logic                                 open_q;
  logic [POSITION_W-1:0]                position_q;
  logic                                 open_d;
  logic [POSITION_W-1:0]                position_d;
  logic [  SEGMENTS-1:0]                ours;
  logic [  SEGMENTS-1:0]                fresh;
  logic [  SEGMENTS-1:0][POSITION_W-1:0] position;
  logic [  SEGMENTS-1:0]                hit_a;
  logic [  SEGMENTS-1:0]                hit_b;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      ours[s]     = open_q;
      fresh[s]    = 1'b0;
      position[s] = position_carried(position_q, s);
      for (int k = 0; k < s; k++) begin
        if (beat_sop[k]) begin
          ours[s]     = (k / 2 == PAIR);
          fresh[s]    = 1'b1;
          position[s] = POSITION_W'(s - k);
        end
        if (beat_eop[k]) begin
          ours[s] = 1'b0;
        end
      end
      if (beat_sop[s]) begin
        ours[s]     = (s / 2 == PAIR);
        fresh[s]    = 1'b1;
        position[s] = '0;
      end
      hit_a[s] = ours[s] && (position[s] == POSITION_A);
      hit_b[s] = ours[s] && (position[s] == POSITION_B);
    end

    open_d     = ours[LAST] && !beat_eop[LAST];
    position_d = position[LAST];
    if (position_d != POSITION_PAST) begin
      position_d = position_d + POSITION_STEP;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      position_q <= '0;
    end else if (advance && beat_valid) begin
      open_q     <= open_d;
      position_q <= position_d;
    end
  end

  // segments to write
  // at most one segment of a beat sits at each position, because a pair starts at most one packet
  // of three segments or more per beat and a packet open from the last beat ends before it
  logic                   take_a;
  logic                   take_b;
  logic [      SEG_W-1:0] seg_a;
  logic [      SEG_W-1:0] seg_b;
  logic                   end_a;
  logic                   end_b;
  logic                   trunc_a;
  logic                   trunc_b;
  logic [SEG_COUNT_W-1:0] count_a;
  logic [SEG_COUNT_W-1:0] count_b;
  logic                   early_a;
  logic                   early_b;

  always_comb begin
    take_a  = advance && beat_valid && (hit_a != '0);
    take_b  = advance && beat_valid && (hit_b != '0);
    early_a = EARLY && ((hit_a & fresh) != '0);
    early_b = EARLY && ((hit_b & fresh) != '0);

    seg_a   = beat_data[0+:SEG_W];
    end_a   = beat_eop[0];
    trunc_a = beat_trunc[0];
    count_a = beat_count[0];
    for (int s = 1; s < SEGMENTS; s++) begin
      if (hit_a[s]) begin
        seg_a   = beat_data[s*SEG_W+:SEG_W];
        end_a   = beat_eop[s];
        trunc_a = beat_trunc[s];
        count_a = beat_count[s];
      end
    end

    seg_b   = beat_data[0+:SEG_W];
    end_b   = beat_eop[0];
    trunc_b = beat_trunc[0];
    count_b = beat_count[0];
    for (int s = 1; s < SEGMENTS; s++) begin
      if (hit_b[s]) begin
        seg_b   = beat_data[s*SEG_W+:SEG_W];
        end_b   = beat_eop[s];
        trunc_b = beat_trunc[s];
        count_b = beat_count[s];
      end
    end
  end

  // deep segments in the start beat leave the fifo in the cycle before their entry is allocated,
  // so they are held for one advancing cycle and written together with the allocation
  logic                   held_a;
  logic                   held_b;
  logic [      SEG_W-1:0] held_seg_a;
  logic [      SEG_W-1:0] held_seg_b;
  logic                   held_end_a;
  logic                   held_end_b;
  logic                   held_trunc_a;
  logic                   held_trunc_b;
  logic [SEG_COUNT_W-1:0] held_count_a;
  logic [SEG_COUNT_W-1:0] held_count_b;

  if (EARLY) begin : g_early
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_a <= 1'b0;
        held_b <= 1'b0;
      end else if (advance) begin
        held_a <= take_a && early_a;
        held_b <= take_b && early_b;
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        held_seg_a   <= seg_a;
        held_seg_b   <= seg_b;
        held_end_a   <= end_a;
        held_end_b   <= end_b;
        held_trunc_a <= trunc_a;
        held_trunc_b <= trunc_b;
        held_count_a <= count_a;
        held_count_b <= count_b;
      end
    end
  end else begin : g_late
    assign held_a       = 1'b0;
    assign held_b       = 1'b0;
    assign held_seg_a   = '0;
    assign held_seg_b   = '0;
    assign held_end_a   = 1'b0;
    assign held_end_b   = 1'b0;
    assign held_trunc_a = 1'b0;
    assign held_trunc_b = 1'b0;
    assign held_count_a = '0;
    assign held_count_b = '0;
  end

  // writes of this cycle, a held segment and one of the beat never fall on the same half
  logic                   put_a;
  logic                   put_b;
  logic [      SEG_W-1:0] put_seg_a;
  logic [      SEG_W-1:0] put_seg_b;
  logic                   put_end_a;
  logic                   put_end_b;
  logic                   put_trunc_a;
  logic                   put_trunc_b;
  logic [SEG_COUNT_W-1:0] put_count_a;
  logic [SEG_COUNT_W-1:0] put_count_b;

  always_comb begin
    put_a       = (take_a && !early_a) || (advance && held_a);
    put_seg_a   = held_a ? held_seg_a : seg_a;
    put_end_a   = held_a ? held_end_a : end_a;
    put_trunc_a = held_a ? held_trunc_a : trunc_a;
    put_count_a = held_a ? held_count_a : count_a;

    put_b       = (take_b && !early_b) || (advance && held_b);
    put_seg_b   = held_b ? held_seg_b : seg_b;
    put_end_b   = held_b ? held_end_b : end_b;
    put_trunc_b = held_b ? held_trunc_b : trunc_b;
    put_count_b = held_b ? held_count_b : count_b;
  end

  // bytes past the end are written as zero, and a packet that ends in its first deep segment
  // zeroes the second half too, so that no byte of an earlier packet is left in its entry
  logic              write_a;
  logic              write_b;
  logic [ SEG_W-1:0] data_a;
  logic [ SEG_W-1:0] data_b;

  assign write_a = put_a;
  assign write_b = put_b || (put_a && put_end_a);
  assign data_a  = seg_masked(put_seg_a, put_end_a, put_count_a);
  assign data_b  = put_b ? seg_masked(put_seg_b, put_end_b, put_count_b) : '0;

  // entry allocation
  logic                  allocate_now;
  logic [DEEP_IDX_W-1:0] current_index;
  logic [DEEP_IDX_W-1:0] write_index;

  assign allocate_now = advance && allocate;

  // the first deep segment is written no earlier than the allocation cycle of its packet, and the
  // next packet of the pair with the full flag is allocated only after its own start, so every
  // write goes to the newest entry. The index leaves advance out, which every write needs anyway,
  // so the RAM address pins and the entry state decode hang on no path from the advance register.
  assign write_index  = allocate ? next_index : current_index;

  // entry state
  logic [DEEP_ENTRIES-1:0][DEEP_LEN_W-1:0] count_q;
  logic [DEEP_ENTRIES-1:0]                 ended_q;
  logic [DEEP_ENTRIES-1:0]                 trunc_q;
  logic [  DEEP_LEN_W-1:0]                 count_base;
  logic [  DEEP_LEN_W-1:0]                 count_written;
  logic                                    end_seen;
  logic                                    end_trunc;

  always_comb begin
    count_base    = allocate ? '0 : count_q[current_index];
    count_written = count_base;
    if (put_a) begin
      count_written = count_written + (put_end_a ? DEEP_LEN_W'(put_count_a) : SEG_LEN);
    end
    if (put_b) begin
      count_written = count_written + (put_end_b ? DEEP_LEN_W'(put_count_b) : SEG_LEN);
    end
    end_seen  = (put_a && put_end_a) || (put_b && put_end_b);
    end_trunc = (put_a && put_end_a) ? put_trunc_a : put_trunc_b;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index    <= '0;
      current_index <= '0;
      count_q       <= '0;
      ended_q       <= '0;
      trunc_q       <= '0;
    end else begin
      if (allocate_now) begin
        next_index             <= (next_index == INDEX_LAST) ? '0 : next_index + INDEX_STEP;
        current_index          <= next_index;
        count_q[next_index]    <= '0;
        ended_q[next_index]    <= 1'b0;
        trunc_q[next_index]    <= 1'b0;
      end
      if (put_a || put_b) begin
        count_q[write_index] <= count_written;
        if (end_seen) begin
          ended_q[write_index] <= 1'b1;
          trunc_q[write_index] <= end_trunc;
        end
      end
    end
  end

  // the RAM address pins take their own copy of both indices, so that their heavily loaded nets
  // stay off the byte count path
  logic [DEEP_IDX_W-1:0] ram_next_index;
  logic [DEEP_IDX_W-1:0] ram_current_index;
  logic [DEEP_IDX_W-1:0] ram_index;

  (* keep *) always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_next_index    <= '0;
      ram_current_index <= '0;
    end else if (allocate_now) begin
      ram_next_index    <= (ram_next_index == INDEX_LAST) ? '0 : ram_next_index + INDEX_STEP;
      ram_current_index <= ram_next_index;
    end
  end

  assign ram_index = allocate ? ram_next_index : ram_current_index;

  // halves of every entry
  logic                  read_now;
  logic [DEEP_IDX_W-1:0] read_index;
  logic [     SEG_W-1:0] read_a;
  logic [     SEG_W-1:0] read_b;

  assign read_now   = advance && deep.read;
  assign read_index = deep.index;

  rpe_ram_1r1w #(
      .WIDTH(SEG_W),
      .DEPTH(DEEP_ENTRIES)
  ) u_ram_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_a),
      .wr_addr(ram_index),
      .wr_data(data_a),
      .rd_en  (read_now),
      .rd_addr(read_index),
      .rd_data(read_a)
  );

  rpe_ram_1r1w #(
      .WIDTH(SEG_W),
      .DEPTH(DEEP_ENTRIES)
  ) u_ram_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_b),
      .wr_addr(ram_index),
      .wr_data(data_b),
      .rd_en  (read_now),
      .rd_addr(read_index),
      .rd_data(read_b)
  );

  // read port
  logic [DEEP_LEN_W-1:0] read_count;
  logic                  read_ended;
  logic                  read_trunc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count <= '0;
      read_ended <= 1'b0;
      read_trunc <= 1'b0;
    end else if (read_now) begin
      read_count <= count_q[read_index];
      read_ended <= ended_q[read_index];
      read_trunc <= trunc_q[read_index];
    end
  end

  assign deep.data  = {read_b, read_a};
  assign deep.count = read_count;
  assign deep.ended = read_ended;
  assign deep.trunc = read_trunc;

  function automatic logic [POSITION_W-1:0] position_carried(input logic [POSITION_W-1:0] start,
                                                             input int segment);
    if (int'(start) + segment >= int'(POSITION_PAST)) begin
      return POSITION_PAST;
    end
    return start + POSITION_W'(segment);
  endfunction

  function automatic logic [SEG_W-1:0] seg_masked(input logic [SEG_W-1:0] data, input logic last,
                                                  input logic [SEG_COUNT_W-1:0] count);
    logic [SEG_W-1:0] result;
    for (int b = 0; b < SEG_BYTES; b++) begin
      result[b*8+:8] = (!last || b < int'(count)) ? data[b*8+:8] : 8'h00;
    end
    return result;
  endfunction

endmodule
