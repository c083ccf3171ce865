module rpe_deep_capture_checker
  import rpe_pkg::*;
#(
    parameter int HOLD_WAIT = rpe_pkg::DEFAULT_HOLD_WAIT,
    parameter int PAIR      = 0
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic                beat_valid,
    input logic [SEGMENTS-1:0] beat_sop,
    input logic [SEGMENTS-1:0] beat_eop,

    input logic                  allocate,
    input logic [DEEP_IDX_W-1:0] next_index,
    input logic                  write_a,
    input logic                  write_b,
    input logic [DEEP_IDX_W-1:0] write_index,
    input logic [DEEP_IDX_W-1:0] ram_index,

    input logic                  read_now,
    input logic [DEEP_IDX_W-1:0] read_index,
    input logic [DEEP_LEN_W-1:0] read_count,
    input logic                  read_ended
);

  localparam int LIVE_CYCLES = LAT_HEAD + LAT_WALK + pass_wait(HOLD_WAIT);
  localparam int BOUND = deep_bound(HOLD_WAIT);
  localparam int AGE_MAX = (LIVE_CYCLES > BOUND) ? LIVE_CYCLES : BOUND;
  localparam int AGE_W = $clog2(AGE_MAX + 1);
  localparam logic [AGE_W-1:0] AGE_TOP = AGE_W'(AGE_MAX);
  localparam logic [AGE_W-1:0] AGE_STEP = AGE_W'(1);
  localparam logic [AGE_W-1:0] LIVE_START = AGE_W'(LIVE_CYCLES - 1);

  // the allocation cycle is one cycle after window close, so the last write of an entry has age
  // BOUND - 2 and a read from age BOUND - 1 on must see the whole entry
  localparam logic [AGE_W-1:0] WRITE_LAST = AGE_W'(BOUND - 2);
  localparam logic [AGE_W-1:0] READ_FIRST = AGE_W'(BOUND - 1);

  // segment positions of this pair's packets from the framing alone, split into segments of a
  // packet open from an earlier beat and segments of a packet that starts in this beat
  logic       open_q;
  logic [2:0] position_q;
  logic       open_d;
  logic       fresh_d;
  logic [2:0] position_d;
  logic [1:0] seen_a;
  logic [1:0] seen_b;
  logic [1:0] early_a;
  logic [1:0] early_b;

  always_comb begin
    open_d     = open_q;
    fresh_d    = 1'b0;
    position_d = position_q;
    seen_a     = '0;
    seen_b     = '0;
    early_a    = '0;
    early_b    = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (beat_sop[s]) begin
        open_d     = (s / 2 == PAIR);
        fresh_d    = 1'b1;
        position_d = '0;
      end
      if (open_d) begin
        if (fresh_d) begin
          early_a = early_a + 2'(position_d == 3'd2);
          early_b = early_b + 2'(position_d == 3'd3);
        end else begin
          seen_a = seen_a + 2'(position_d == 3'd2);
          seen_b = seen_b + 2'(position_d == 3'd3);
        end
        if (position_d != 3'd7) begin
          position_d = position_d + 3'd1;
        end
      end
      if (beat_eop[s]) begin
        open_d = 1'b0;
      end
    end
  end

  // segments of the start beat are written in the next advancing cycle
  logic pending_a;
  logic pending_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      position_q <= '0;
      pending_a  <= 1'b0;
      pending_b  <= 1'b0;
    end else if (advance) begin
      pending_a <= beat_valid && early_a != '0;
      pending_b <= beat_valid && early_b != '0;
      if (beat_valid) begin
        open_q     <= open_d;
        position_q <= position_d;
      end
    end
  end

  // halves written since allocation
  logic [DEEP_ENTRIES-1:0] written_a;
  logic [DEEP_ENTRIES-1:0] written_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_a <= '0;
      written_b <= '0;
    end else if (advance) begin
      if (allocate) begin
        written_a[next_index] <= 1'b0;
        written_b[next_index] <= 1'b0;
      end
      if (write_a) begin
        written_a[write_index] <= 1'b1;
      end
      if (write_b) begin
        written_b[write_index] <= 1'b1;
      end
    end
  end

  // age since allocation and cycles of life left, per entry
  logic [DEEP_ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [DEEP_ENTRIES-1:0][AGE_W-1:0] age_now;
  logic [DEEP_ENTRIES-1:0][AGE_W-1:0] live_q;
  logic [DEEP_ENTRIES-1:0]            used_q;

  always_comb begin
    age_now = age_q;
    if (advance && allocate) begin
      age_now[next_index] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q  <= '0;
      live_q <= '0;
      used_q <= '0;
    end else if (advance) begin
      for (int e = 0; e < DEEP_ENTRIES; e++) begin
        age_q[e] <= (age_now[e] == AGE_TOP) ? AGE_TOP : age_now[e] + AGE_STEP;
        if (live_q[e] != '0) begin
          live_q[e] <= live_q[e] - AGE_STEP;
        end
      end
      if (allocate) begin
        live_q[next_index] <= LIVE_START;
        used_q[next_index] <= 1'b1;
      end
    end
  end

  // writes of one beat
  a_one_segment_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && beat_valid) |-> (seen_a + early_a) <= 2'd1);

  a_one_segment_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && beat_valid) |-> (seen_b + early_b) <= 2'd1);

  a_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> (write_a == ((beat_valid && seen_a != '0) || pending_a)));

  a_write_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && ((beat_valid && seen_b != '0) || pending_b)) |-> write_b);

  a_held_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && pending_a) |-> !(beat_valid && seen_a != '0));

  a_held_alone_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && pending_b) |-> !(beat_valid && seen_b != '0));

  a_held_with_allocation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && (pending_a || pending_b)) |-> allocate);

  a_half_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_a && !allocate) |-> !written_a[write_index]);

  a_half_once_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_b && !allocate) |-> !written_b[write_index]);

  a_write_only_advancing :
  assert property (@(posedge clk) disable iff (!rst_n) (write_a || write_b) |-> advance);

  // entries
  a_no_live_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && allocate) |-> (live_q[next_index] == '0));

  a_ram_index :
  assert property (@(posedge clk) disable iff (!rst_n) ram_index == write_index);

  a_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_a || write_b) |-> used_q[write_index] || allocate);

  a_write_before_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_a || write_b) |-> (age_now[write_index] <= WRITE_LAST));

  a_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_now && used_q[read_index] && age_now[read_index] >= READ_FIRST)
      |=> (read_ended || read_count == DEEP_LEN_W'(DEEP_BYTES)));

  c_write_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      (write_a || write_b) && (age_now[write_index] == WRITE_LAST));

  c_read_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_now && used_q[read_index] && age_now[read_index] == READ_FIRST);

  c_zero_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_b && !(beat_valid && seen_b != '0) && !pending_b);

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) advance && pending_a && pending_b);

  c_reuse :
  cover property (@(posedge clk) disable iff (!rst_n)
      advance && allocate && used_q[next_index]);

endmodule

bind rpe_deep_capture rpe_deep_capture_checker #(
    .HOLD_WAIT(HOLD_WAIT),
    .PAIR     (PAIR)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .advance    (advance),
    .beat_valid (beat_valid),
    .beat_sop   (beat_sop),
    .beat_eop   (beat_eop),
    .allocate   (allocate),
    .next_index (next_index),
    .write_a    (write_a),
    .write_b    (write_b),
    .write_index(write_index),
    .ram_index  (ram_index),
    .read_now   (read_now),
    .read_index (read_index),
    .read_count (read_count),
    .read_ended (read_ended)
);
