module rpe_tb_tx_monitor
  import rpe_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                            m_axis_tvalid,
    output logic                            m_axis_tready,
    input  logic [           BEAT_BITS-1:0] m_axis_tdata,
    input  logic [            SEGMENTS-1:0] m_axis_tsop,
    input  logic [            SEGMENTS-1:0] m_axis_teop,
    input  logic [          8*SEGMENTS-1:0] m_axis_tcount,
    input  logic [            SEGMENTS-1:0] m_axis_terr,
    input  logic [          4*SEGMENTS-1:0] m_axis_tport,
    input  logic [            SEGMENTS-1:0] m_axis_ttrunc,
    input  logic [    MD_BITS*SEGMENTS-1:0] m_axis_tmeta,
    input  logic [STATUS_BITS*SEGMENTS-1:0] m_axis_tstatus,
    input  logic [          4*SEGMENTS-1:0] m_axis_tl4,
    input  logic [          2*SEGMENTS-1:0] m_axis_tiplen,

    input logic                advance,
    input logic [SEGMENTS-1:0] admit
);

  localparam int BEAT_FIELDS = BEAT_BITS + SEGMENTS * (1 + 1 + 8 + 1 + 4 + 1 + MD_BITS + STATUS_BITS + 4 + 2);

  class tb_admission;
    longint cycle;
    longint unstalled;
    bit frozen;
  endclass

  tb_admission admissions[SEGMENTS][$];
  tb_admission presented[SEGMENTS];
  longint present_cycle[SEGMENTS];

  longint unstalled;
  logic [15:0] advance_history;
  logic refused;
  logic [BEAT_FIELDS-1:0] saved_beat;
  int latency_errors;

  // packet being reassembled
  bit open;
  tb_packet open_packet;
  tb_expect open_variant;
  int open_epoch;
  int open_expected_epoch;
  longint open_admit_cycle;
  longint open_out_cycle;
  longint open_present_cycle;
  logic [MD_BITS-1:0] open_md;
  logic [STATUS_BITS-1:0] open_status;
  byte unsigned got[$];

  wire [BEAT_FIELDS-1:0] beat_fields = {
    m_axis_tdata,
    m_axis_tsop,
    m_axis_teop,
    m_axis_tcount,
    m_axis_terr,
    m_axis_tport,
    m_axis_ttrunc,
    m_axis_tmeta,
    m_axis_tstatus,
    m_axis_tl4,
    m_axis_tiplen
  };

  function automatic bit busy();
    return open || expected.size() != 0;
  endfunction

  function automatic int pending_admissions();
    int total = 0;
    for (int s = 0; s < SEGMENTS; s++) total += admissions[s].size();
    return total;
  endfunction

  function automatic void clear();
    for (int s = 0; s < SEGMENTS; s++) begin
      admissions[s].delete();
      presented[s] = null;
    end
    open = 0;
    open_packet = null;
    got.delete();
    stats_clear();
  endfunction

  function automatic byte unsigned segment_byte(int s, int i);
    return m_axis_tdata[8*(SEG_BYTES*s+i)+:8];
  endfunction

  function automatic bit starts_like(tb_packet packet, int s);
    int n = (packet.data.size() < SEG_BYTES) ? packet.data.size() : SEG_BYTES;
    if (packet.start_seg != s || packet.port != int'(m_axis_tport[4*s+:4])) return 0;
    for (int i = 0; i < n; i++) if (packet.data[i] != segment_byte(s, i)) return 0;
    return 1;
  endfunction

  function automatic void record_latency(tb_admission admission);
    int latency = int'(unstalled - admission.unstalled);
    bit mode = predict_pass(admission.cycle);
    if (latency_count[mode] == 0 || latency < latency_min[mode]) latency_min[mode] = latency;
    if (latency_count[mode] == 0 || latency > latency_max[mode]) latency_max[mode] = latency;
    latency_count[mode]++;
    if (latency != mode_latency(mode) && latency_errors < 5) begin
      latency_errors++;
      fail($sformatf("latency %0d unstalled cycles for the packet admitted in cycle %0d, expected %0d",
                     latency, admission.cycle, mode_latency(mode)));
    end
  endfunction

  // A head window completes in the cycle in which the beat with its byte 256, or its end when that
  // comes first, is accepted. The metadata is out in the first cycle that presents the start segment.
  function automatic void note_port_latency(tb_packet packet, bit truncated);
    int latency;
    tb_latency_row row = null;
    if (truncated) begin
      port_latency_left_out++;
      return;
    end
    if (packet.window_cycle < 0) begin
      fail($sformatf("packet %0d left before its head window was sent", packet.id));
      return;
    end
    latency = int'(open_present_cycle - packet.window_cycle);
    if (port_latency_count == 0 || latency < port_latency_min) port_latency_min = latency;
    if (port_latency_count == 0 || latency > port_latency_max) port_latency_max = latency;
    port_latency_count++;
    foreach (port_rows[i]) if (port_rows[i].label == packet.label) row = port_rows[i];
    if (row == null) begin
      row = new();
      row.label = packet.label;
      port_rows.push_back(row);
    end
    row.add(packet.start_seg, latency);
  endfunction

  function automatic void note_admission(int s);
    tb_admission admission = new();
    int unstalled_seen = 0;
    admission.cycle = cycle;
    admission.unstalled = unstalled;
    admission.frozen = 0;

    // a stall shortly before the close means the freeze fell between start beat and close
    for (int k = 1; k < 16; k++) begin
      if (!advance_history[k-1]) begin
        admission.frozen = 1;
        break;
      end
      unstalled_seen++;
      if (unstalled_seen >= 3) break;
    end
    admissions[s].push_back(admission);
  endfunction

  function automatic void cover_commit(longint admit_cycle, bit frozen);
    longint latest = -1;
    foreach (commit_cycles[i]) if (commit_cycles[i] <= admit_cycle) latest = commit_cycles[i];
    if (!cov_enable || latest < 0) return;
    if (admit_cycle - latest <= 5) commit_cov[admit_cycle-latest][frozen] = 1;
  endfunction

  function automatic void start_packet(int s);
    tb_admission admission = presented[s];
    longint admit_cycle = (admission != null) ? admission.cycle : cycle;
    int match = -1;

    open = 1;
    open_packet = null;
    open_variant = null;
    stat_pkt_in++;
    stat_pkt_out++;
    got.delete();
    open_md = m_axis_tmeta[MD_BITS*s+:MD_BITS];
    open_status = m_axis_tstatus[STATUS_BITS*s+:STATUS_BITS];
    open_expected_epoch = predict_epoch(admit_cycle);
    open_admit_cycle = admit_cycle;
    open_out_cycle = cycle;
    open_present_cycle = present_cycle[s];
    if (admission != null) cover_commit(admit_cycle, admission.frozen);

    if (expected.size() == 0) begin
      fail($sformatf("unexpected packet starting in segment %0d", s));
      return;
    end
    if (!tolerate_drops) begin
      match = 0;
    end else begin
      for (int i = 0; i < expected.size() && i < 64; i++) begin
        if (starts_like(expected[i], s)) begin
          match = i;
          break;
        end
      end
      if (match < 0) begin
        fail($sformatf("packet starting in segment %0d matches no packet sent", s));
        return;
      end
      skipped_packets += match;
    end
    repeat (match) void'(expected.pop_front());
    open_packet = expected.pop_front();

    if (open_packet.start_seg != s)
      fail($sformatf("packet %0d starts in segment %0d, sent in segment %0d", open_packet.id, s,
                     open_packet.start_seg));
    if (int'(m_axis_tport[4*s+:4]) != open_packet.port)
      fail($sformatf("packet %0d port %0h, sent %0h", open_packet.id, m_axis_tport[4*s+:4],
                     open_packet.port));
    open_epoch = open_expected_epoch;
    open_variant = open_packet.variant[open_epoch];
    if (open_variant == null) begin
      open_epoch = 1 - open_epoch;
      open_variant = open_packet.variant[open_epoch];
    end
    tb_top.u_coverage.sample_packet(s, open_packet.id, open_status, admit_cycle,
                                    admission != null && admission.frozen);
  endfunction

  function automatic void finish_packet(int s);
    tb_packet packet = open_packet;
    tb_expect variant = open_variant;
    tb_expect cut_variant = null;
    int out_len = got.size();
    bit trunc_seen = m_axis_ttrunc[s];
    int count = int'(m_axis_tcount[8*s+:8]);
    int l4_seen = int'(m_axis_tl4[4*s+:4]);
    int l4_expected;
    int iplen_seen = int'(m_axis_tiplen[2*s+:2]);
    int iplen_expected;
    bit cut;
    int expected_len;
    int end_used;

    open = 0;
    packets_out++;
    last_out_cycle = cycle;
    if (trunc_seen) truncated_out++;
    if (packet == null) return;

    cut = tolerate_drops && trunc_seen && !variant.trunc && out_len < variant.out_len;
    if (cut) cut_packets++;
    // packets cut or closed by normalisation rules 2 to 4 are left out, and dropped ones never leave
    if (port_latency_on) note_port_latency(packet, trunc_seen || variant.trunc);
    if (cut && variant.cut.exists(out_len)) cut_variant = variant.cut[out_len];
    expected_len = cut ? out_len : variant.out_len;

    // framing
    if (out_len != expected_len)
      fail($sformatf("packet %0d left with %0d bytes, expected %0d", packet.id, out_len,
                     expected_len));
    if (trunc_seen != (cut || variant.trunc))
      fail($sformatf("packet %0d ttrunc %0d, expected %0d", packet.id, trunc_seen,
                     cut || variant.trunc));
    if (trunc_seen && count != SEG_BYTES)
      fail($sformatf("packet %0d truncated end with count %0d", packet.id, count));
    if (m_axis_terr[s] != (packet.err && !trunc_seen && out_len == packet.data.size()))
      fail($sformatf("packet %0d MAC error %0d on its end", packet.id, m_axis_terr[s]));

    // data
    for (int i = 0; i < out_len && i < packet.data.size(); i++) begin
      if (got[i] != packet.data[i]) begin
        fail($sformatf("packet %0d byte %0d is %02h, sent %02h", packet.id, i, got[i],
                       packet.data[i]));
        break;
      end
    end
    end_used = out_len - SEG_BYTES * ((out_len - 1) / SEG_BYTES);
    if (!trunc_seen && out_len == packet.data.size()) begin
      for (int i = 0; i < packet.tail.size(); i++) begin
        if (segment_byte(s, end_used + i) != packet.tail[i]) begin
          fail($sformatf("packet %0d byte %0d past its end not passed as received", packet.id,
                         end_used + i));
          break;
        end
      end
    end

    // l4 checks and statistics
    begin
      int walk_cut = (cut && (out_len <= 2 * SEG_BYTES || cut_variant != null)) ? out_len : 0;
      bit resumed = 0;
      if (cut_variant != null) resumed = cut_variant.status[ST_RESUMED];
      else if (walk_cut == 0) resumed = variant.status[ST_RESUMED];
      if (variant.walk.exists(walk_cut)) begin
        // a cut past the window keeps the walk, and its truncated end decides the end results,
        // unless the second pass read past the window
        if (!cut) begin
          l4_expected = variant.l4;
          iplen_expected = variant.iplen;
        end else if (cut_variant != null) begin
          l4_expected = cut_variant.l4;
          iplen_expected = cut_variant.iplen;
        end else if (walk_cut != 0) begin
          l4_expected = variant.walk[walk_cut].l4;
          iplen_expected = variant.walk[walk_cut].iplen;
        end else begin
          l4_expected = l4_truncated(variant.l4);
          iplen_expected = iplen_truncated(variant.iplen);
        end
        if (l4_seen != l4_expected)
          fail($sformatf("packet %0d m_axis_tl4 %h on its end, expected %h", packet.id, l4_seen,
                         l4_expected));
        if (iplen_seen != iplen_expected)
          fail($sformatf("packet %0d m_axis_tiplen %0d on its end, expected %0d", packet.id,
                         iplen_seen, iplen_expected));
        stats_add(variant.walk[walk_cut], l4_expected, iplen_expected, resumed);
        tb_top.u_coverage.sample_checksum(s, l4_seen, iplen_seen, open_status);
        if (stat_log_enable) begin
          tb_stat_record record = new();
          record.admit_cycle = open_admit_cycle;
          record.out_cycle = open_out_cycle;
          record.end_cycle = cycle;
          record.l4 = l4_expected;
          record.iplen = iplen_expected;
          record.walk = variant.walk[walk_cut];
          stat_log.push_back(record);
        end
      end else fail($sformatf("packet %0d has no walk for a length of %0d", packet.id, out_len));
    end

    // metadata and status
    if (cut_variant != null) begin
      if (open_status !== cut_variant.status)
        fail($sformatf("packet %0d cut at %0d bytes: status %h, expected %h", packet.id, out_len,
                       open_status, cut_variant.status));
      if (open_md !== cut_variant.md)
        fail($sformatf("packet %0d cut at %0d bytes: metadata %h, expected %h", packet.id, out_len,
                       open_md, cut_variant.md));
    end else if (cut && out_len <= 256) begin
      if (!open_status[ST_TRUNC] || open_status[ST_FULL] ||
          int'(open_status[ST_WIN_LEN+:9]) != out_len)
        fail($sformatf("packet %0d cut at %0d bytes: status truncated %0d full %0d window %0d",
                       packet.id, out_len, open_status[ST_TRUNC], open_status[ST_FULL],
                       open_status[ST_WIN_LEN+:9]));
    end else begin
      if (open_status !== variant.status)
        fail($sformatf({"packet %0d status %h, expected %h (exception %0d, expected %0d; ",
                        "epoch %0d, predicted %0d)"}, packet.id, open_status, variant.status,
                       open_status[4:0], variant.status[4:0], open_status[ST_EPOCH],
                       open_expected_epoch));
      if (open_md !== variant.md)
        fail($sformatf("packet %0d metadata %h, expected %h", packet.id, open_md, variant.md));
    end
  endfunction

  function automatic void take_beat();
    bit used = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      logic [MD_BITS-1:0] md = m_axis_tmeta[MD_BITS*s+:MD_BITS];
      logic [STATUS_BITS-1:0] status = m_axis_tstatus[STATUS_BITS*s+:STATUS_BITS];
      if (!m_axis_tsop[s] && (md != '0 || status != '0))
        fail($sformatf("metadata or status on segment %0d without a start", s));
      if (m_axis_ttrunc[s] && !m_axis_teop[s])
        fail($sformatf("ttrunc on segment %0d without an end", s));
      if (!m_axis_teop[s] && m_axis_tl4[4*s+:4] != 0)
        fail($sformatf("m_axis_tl4 %h on segment %0d without an end", m_axis_tl4[4*s+:4], s));
      if (!m_axis_teop[s] && m_axis_tiplen[2*s+:2] != 0)
        fail($sformatf("m_axis_tiplen %0d on segment %0d without an end", m_axis_tiplen[2*s+:2],
                       s));
      if (!m_axis_teop[s] && (m_axis_tcount[8*s+:8] != 0 || m_axis_terr[s]))
        fail($sformatf("count %0d or MAC error %0d on segment %0d without an end",
                       m_axis_tcount[8*s+:8], m_axis_terr[s], s));
      if (m_axis_teop[s] && (m_axis_tcount[8*s+:8] == 0 || m_axis_tcount[8*s+:8] > SEG_BYTES))
        fail($sformatf("end count %0d on segment %0d", m_axis_tcount[8*s+:8], s));
      if (!m_axis_tsop[s] && m_axis_tport[4*s+:4] != 0)
        fail($sformatf("port %0h on segment %0d without a start", m_axis_tport[4*s+:4], s));
      if (m_axis_tsop[s]) begin
        if (open) begin
          fail($sformatf("start in segment %0d while a packet is open", s));
          if (open_packet != null) expected.push_front(open_packet);
          open = 0;
        end
        start_packet(s);
      end
      if (open) begin
        int n = SEG_BYTES;
        used = 1;
        if (m_axis_teop[s]) begin
          n = int'(m_axis_tcount[8*s+:8]);
          if (n == 0 || n > SEG_BYTES) n = SEG_BYTES;
        end
        for (int i = 0; i < n; i++) got.push_back(segment_byte(s, i));
        if (m_axis_teop[s]) finish_packet(s);
      end else if (m_axis_teop[s]) begin
        fail($sformatf("end in segment %0d without a start", s));
      end
    end
    if (!used) fail("transmit beat with no segment of a packet");
  endfunction

  // sample
  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
      refused <= 1'b0;
      advance_history = '0;
    end else begin
      if (advance) unstalled++;
      for (int s = 0; s < SEGMENTS; s++) begin
        if (admit[s]) begin
          if (!advance) fail($sformatf("admit[%0d] in a stalled cycle", s));
          note_admission(s);
        end
      end
      advance_history = {advance_history[14:0], advance};

      if (refused) begin
        if (!m_axis_tvalid) fail("m_axis_tvalid fell while the beat was refused");
        else if (beat_fields != saved_beat) fail("transmit beat changed while refused");
      end

      if (m_axis_tvalid && !refused) begin
        for (int s = 0; s < SEGMENTS; s++) begin
          presented[s] = null;
          if (m_axis_tsop[s]) begin
            present_cycle[s] = cycle;
            if (admissions[s].size() != 0) presented[s] = admissions[s].pop_front();
            if (presented[s] == null) fail($sformatf("start in segment %0d without admission", s));
            else record_latency(presented[s]);
          end
        end
      end

      if (m_axis_tvalid && m_axis_tready) begin
        if (first_out_cycle < 0) first_out_cycle = cycle;
        take_beat();
        note_progress();
      end
      if (port_latency_on && !m_axis_tready)
        fail("m_axis_tready low while the latency from the receive port is measured");
      refused <= m_axis_tvalid && !m_axis_tready;
      saved_beat <= beat_fields;
    end
  end

  // drive
  always @(negedge clk) begin
    if (force_tready_low) m_axis_tready = 1'b0;
    else if (bp_mode == 1) m_axis_tready = m_axis_tvalid && !rng_tx.percent(bp_pct);
    else m_axis_tready = !rng_tx.percent(bp_pct);
  end

  initial begin
    m_axis_tready = 1'b0;
    unstalled = 0;
    refused = 1'b0;
    advance_history = '0;
    latency_errors = 0;
    clear();
  end

endmodule
