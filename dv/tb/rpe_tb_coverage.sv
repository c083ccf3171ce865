module rpe_tb_coverage
  import rpe_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic [  1:0] s_axis_tsop,
    input logic [  1:0] s_axis_teop,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [  1:0] m_axis_tsop,
    input logic [  1:0] m_axis_teop,
    input logic         advance
);
  localparam int HISTORY = 1024;
  localparam int EXC_ENCAP_LIMIT = 8;
  localparam int NO_VALUE = -1;

  // packet features from the model, by packet id and epoch
  class tb_features;
    int gre;
    int format[2];
    int region_end[2];
  endclass

  tb_features features[int][2];

  // stall count at each recent cycle
  longint stalls;
  longint stall_history[HISTORY];

  // sampled values
  int side;
  int segment;
  int framing;
  bit stalled;
  int lane;
  int exception;
  int epoch;
  int depth;
  int gre;
  int format;
  int region_end;
  int offset;
  bit frozen;
  int l4_first;
  int l4_second;
  int ip4_first;
  int ip4_second;

  covergroup cg_framing;
    cp_side: coverpoint side {bins receive = {0}; bins transmit = {1};}
    cp_segment: coverpoint segment {bins segment[] = {[0 : 1]};}
    cp_framing: coverpoint framing {
      bins start = {2'b10};
      bins end_of_packet = {2'b01};
      bins start_and_end = {2'b11};
    }
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_framing: cross cp_side, cp_segment, cp_framing, cp_stalled;
  endgroup

  covergroup cg_packet;
    cp_lane: coverpoint lane {bins lane[] = {[0 : 1]};}
    cp_exception: coverpoint exception {bins code[] = {[0 : 12]};}
    cp_depth: coverpoint depth {bins depth[] = {[0 : 3]};}
    cp_epoch: coverpoint epoch {bins epoch[] = {[0 : 1]};}
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_exception_lane: cross cp_exception, cp_lane, cp_stalled;
    x_exception_epoch: cross cp_exception, cp_epoch;
    x_depth_stalled: cross cp_depth, cp_stalled;
    x_depth_epoch: cross cp_depth, cp_epoch;
  endgroup

  covergroup cg_gre;
    cp_flags: coverpoint gre {bins c_k_s[] = {[0 : 7]};}
    cp_epoch: coverpoint epoch {bins epoch[] = {[0 : 1]};}
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_flags_stalled: cross cp_flags, cp_stalled;
    x_flags_epoch: cross cp_flags, cp_epoch;
  endgroup

  covergroup cg_tlv;
    cp_format: coverpoint format {bins ipv6 = {0}; bins tcp = {1}; bins geneve = {2};}
    cp_end: coverpoint region_end {
      bins pad1 = {1};
      bins padn = {2};
      bins end_of_list = {3};
      bins zero_length = {4};
    }
    cp_epoch: coverpoint epoch {bins epoch[] = {[0 : 1]};}
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_format_stalled: cross cp_format, cp_stalled;
    x_format_epoch: cross cp_format, cp_epoch;
    x_end_stalled: cross cp_end, cp_stalled;
    x_end_epoch: cross cp_end, cp_epoch;
  endgroup

  covergroup cg_commit;
    cp_offset: coverpoint offset {bins offset[] = {[0 : 5]};}
    cp_frozen: coverpoint frozen {bins free = {0}; bins frozen = {1};}
    cp_epoch: coverpoint epoch {bins epoch[] = {[0 : 1]};}
    x_offset_frozen: cross cp_offset, cp_frozen;
    x_offset_epoch: cross cp_offset, cp_epoch;
  endgroup

  covergroup cg_checksum;
    cp_segment: coverpoint segment {bins segment[] = {[0 : 1]};}
    cp_l4_first: coverpoint l4_first {bins result[] = {[0 : 3]};}
    cp_l4_second: coverpoint l4_second {bins result[] = {[0 : 3]};}
    cp_ip4_first: coverpoint ip4_first {bins result[] = {[0 : 2]};}
    cp_ip4_second: coverpoint ip4_second {bins result[] = {[0 : 2]};}
    x_l4_segment: cross cp_l4_first, cp_segment;
  endgroup

  cg_framing framing_cover = new;
  cg_packet packet_cover = new;
  cg_gre gre_cover = new;
  cg_tlv tlv_cover = new;
  cg_commit commit_cover = new;
  cg_checksum checksum_cover = new;

  // beats at both ports
  always @(posedge clk) begin
    stall_history[cycle%HISTORY] <= stalls;
    if (rst_n && !advance) stalls <= stalls + 1;
    if (rst_n && s_axis_tvalid) sample_framing(0, s_axis_tsop, s_axis_teop, !advance);
    if (rst_n && m_axis_tvalid) sample_framing(1, m_axis_tsop, m_axis_teop, !m_axis_tready);
  end

  function automatic void sample_framing(int port_side, logic [1:0] sop, logic [1:0] eop,
                                         bit held);
    for (int s = 0; s < 2; s++) begin
      side = port_side;
      segment = s;
      framing = {sop[s], eop[s]};
      stalled = held;
      if (framing != 0) framing_cover.sample();
    end
  endfunction

  // V <id> <epoch> <gre> <region 0> <region 1>
  function automatic void note_features(string fields[$]);
    tb_features item = new();
    if (fields.size() != 6 || !is_decimal(fields[1]) || !is_decimal(fields[2])) begin
      fail($sformatf("unparsed cover line, %0d fields", fields.size()));
      return;
    end
    item.gre = (fields[3] == "-") ? NO_VALUE : fields[3].atoi();
    for (int r = 0; r < 2; r++) begin
      string text = fields[4+r];
      if (text == "-") begin
        item.format[r] = NO_VALUE;
        item.region_end[r] = NO_VALUE;
      end else if (text.len() == 2 && is_decimal(text)) begin
        item.format[r] = text[0] - "0";
        item.region_end[r] = text[1] - "0";
      end else begin
        fail($sformatf("unparsed cover region %s", text));
        return;
      end
    end
    features[fields[1].atoi()][fields[2].atoi()&1] = item;
  endfunction

  // a packet whose start segment the monitor has taken
  function automatic void sample_packet(int s, int id, logic [STATUS_BITS-1:0] status,
                                        longint admit_cycle, bit frozen_close);
    tb_features item;
    longint latest = -1;
    lane = s;
    exception = int'(status[4:0]);
    epoch = int'(status[ST_EPOCH]);
    depth = int'(status[16:15]);
    if (exception == EXC_ENCAP_LIMIT && depth == 2) depth = 3;
    if (cycle - admit_cycle >= HISTORY) stalled = 1;
    else stalled = stalls != stall_history[admit_cycle%HISTORY];
    packet_cover.sample();

    if (features.exists(id) && features[id][epoch] != null) begin
      item = features[id][epoch];
      if (item.gre != NO_VALUE) begin
        gre = item.gre;
        gre_cover.sample();
      end
      for (int r = 0; r < 2; r++) begin
        if (item.format[r] == NO_VALUE) continue;
        format = item.format[r];
        region_end = item.region_end[r];
        tlv_cover.sample();
      end
    end

    foreach (commit_cycles[i]) if (commit_cycles[i] <= admit_cycle) latest = commit_cycles[i];
    if (latest >= 0 && admit_cycle - latest <= 5) begin
      offset = int'(admit_cycle - latest);
      frozen = frozen_close;
      commit_cover.sample();
    end
  endfunction

  // a packet whose end segment the monitor has taken, with its start's status word
  function automatic void sample_checksum(int s, int l4, logic [STATUS_BITS-1:0] status);
    segment = s;
    l4_first = l4 & 3;
    l4_second = (l4 >> 2) & 3;
    ip4_first = int'(status[321:320]);
    ip4_second = int'(status[323:322]);
    checksum_cover.sample();
  endfunction

endmodule
