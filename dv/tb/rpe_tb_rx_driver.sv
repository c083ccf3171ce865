module rpe_tb_rx_driver
  import rpe_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                  s_axis_tvalid,
    input  logic                  s_axis_tready,
    output logic [ BEAT_BITS-1:0] s_axis_tdata,
    output logic [  SEGMENTS-1:0] s_axis_tsop,
    output logic [  SEGMENTS-1:0] s_axis_teop,
    output logic [8*SEGMENTS-1:0] s_axis_tcount,
    output logic [  SEGMENTS-1:0] s_axis_terr,
    output logic [4*SEGMENTS-1:0] s_axis_tport
);

  // token bucket in units of 1/3072 byte, so that one cycle earns rate_gbps * 1000
  localparam longint TOKEN_SCALE = 3072;
  localparam longint TOKEN_CAP = 300 * SEGMENTS * TOKEN_SCALE;

  tb_packet current;
  int offset;
  int hold_left;
  bit idle_drawn;
  longint tokens;
  bit accepted;
  // packets whose head window completes in the beat on the bus
  tb_packet window_done[$];

  function automatic bit busy();
    return current != null || rx_queue.size() != 0 || s_axis_tvalid || hold_left != 0;
  endfunction

  // the window is the start segment and the packet's next one, so it ends at byte 256 or earlier
  function automatic int window_bytes(tb_packet packet);
    return (packet.data.size() < 2 * SEG_BYTES) ? packet.data.size() : 2 * SEG_BYTES;
  endfunction

  task automatic junk();
    for (int i = 0; i < BEAT_BITS / 32; i++) s_axis_tdata[32*i+:32] = rng_rx.next();
    s_axis_tcount = (8 * SEGMENTS)'(rng_rx.next());
    s_axis_terr = SEGMENTS'(rng_rx.next());
    s_axis_tport = (4 * SEGMENTS)'(rng_rx.next());
    s_axis_tsop = '0;
    s_axis_teop = '0;
  endtask

  task automatic build_beat();
    int hold_max = 0;
    int cost = 0;
    tb_packet touched[$];
    window_done.delete();
    junk();

    // stray beat
    if (current == null && rx_queue.size() != 0 && rx_queue[0].stray) begin
      void'(rx_queue.pop_front());
      s_axis_tvalid = 1'b1;
      hold_left = 0;
      return;
    end

    for (int s = 0; s < SEGMENTS; s++) begin
      if (current == null && rx_queue.size() != 0 && !rx_queue[0].stray) begin
        tb_packet next_packet = rx_queue[0];
        if (next_packet.seg < 0 || next_packet.seg == s) begin
          void'(rx_queue.pop_front());
          current = next_packet;
          offset = 0;
          s_axis_tsop[s] = 1'b1;
          s_axis_tport[4*s+:4] = 4'(current.port);
          current.start_seg = s;
          current.start_cycle = cycle;
          current.beats = 0;
          if (current.has_expect()) expected.push_back(current);
          else dropped_expected++;
          packets_in++;
          cost += 20;
        end
      end
      if (current != null) begin
        int remaining = current.data.size() - offset;
        int used = (remaining < SEG_BYTES) ? remaining : SEG_BYTES;
        if (touched.size() == 0 || touched[$] != current) touched.push_back(current);
        for (int i = 0; i < used; i++) s_axis_tdata[8*(SEG_BYTES*s+i)+:8] = current.data[offset+i];
        offset += used;
        cost += used;
        if (offset - used < window_bytes(current) && offset >= window_bytes(current))
          window_done.push_back(current);
        if (offset == current.data.size() && current.open_end) begin
          current.tail = new[0];
          current = null;
        end else if (offset == current.data.size()) begin
          s_axis_teop[s] = 1'b1;
          s_axis_tcount[8*s+:8] = 8'(used);
          // a full end segment may be counted as 0 or above 128
          if (used == SEG_BYTES && count_alias_pct > 0 && rng_rx.percent(count_alias_pct))
            s_axis_tcount[8*s+:8] = rng_rx.below(2) ? 8'd0 : 8'(SEG_BYTES + 1 + rng_rx.below(127));
          s_axis_terr[s] = current.err;
          current.tail = new[SEG_BYTES - used];
          foreach (current.tail[i]) current.tail[i] = s_axis_tdata[8*(SEG_BYTES*s+used+i)+:8];
          current = null;
        end
      end
    end
    foreach (touched[i]) begin
      touched[i].beats++;
      if ((touched[i].hold_beat == 0 || touched[i].beats == touched[i].hold_beat) &&
          touched[i].hold > hold_max)
        hold_max = touched[i].hold;
    end
    s_axis_tvalid = 1'b1;
    hold_left = hold_max;
    // a held gap is exact, so no random idle beat may lengthen it past the wait
    if (hold_max > 0) idle_drawn = 1;
    bytes_offered += cost;
    if (rate_gbps > 0) tokens -= cost * TOKEN_SCALE;
  endtask

  // sample
  always @(posedge clk) begin
    accepted <= rst_n && s_axis_tvalid && s_axis_tready;
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (first_in_cycle < 0) first_in_cycle = cycle;
      last_in_cycle = cycle;
      note_progress();
      foreach (window_done[i]) window_done[i].window_cycle = cycle;
      window_done.delete();
    end
  end

  // drive
  always @(negedge clk) begin
    if (!rst_n) begin
      current = null;
      offset = 0;
      hold_left = 0;
      idle_drawn = 0;
      tokens = 0;
      s_axis_tvalid = 1'b0;
      window_done.delete();
      junk();
    end else if (s_axis_tvalid && !accepted) begin
      // refused beat stays on the bus
    end else begin
      s_axis_tvalid = 1'b0;
      if (rate_gbps > 0) begin
        tokens += longint'(rate_gbps) * 1000;
        if (tokens > TOKEN_CAP) tokens = TOKEN_CAP;
      end
      if (hold_left > 0) begin
        hold_left--;
        junk();
      end else if (current == null && rx_queue.size() == 0) begin
        junk();
      end else if (!idle_drawn && rng_rx.percent(idle_pct)) begin
        idle_drawn = 1;
        junk();
      end else if (rate_gbps > 0 && tokens < 0) begin
        idle_drawn = 1;
        junk();
      end else begin
        idle_drawn = 0;
        build_beat();
      end
    end
  end

  initial begin
    current = null;
    s_axis_tvalid = 1'b0;
    accepted = 1'b0;
    hold_left = 0;
    tokens = 0;
    junk();
  end

endmodule
