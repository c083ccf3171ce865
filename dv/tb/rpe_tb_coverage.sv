module rpe_tb_coverage
  import rpe_tb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                s_axis_tvalid,
    input logic [SEGMENTS-1:0] s_axis_tsop,
    input logic [SEGMENTS-1:0] s_axis_teop,
    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic [SEGMENTS-1:0] m_axis_tsop,
    input logic [SEGMENTS-1:0] m_axis_teop,
    input logic                advance
);
  localparam int HISTORY = 1024;
  localparam int EXC_ENCAP_LIMIT = 8;
  localparam int NO_VALUE = -1;
  localparam int EXC_LENGTH = 4;
  localparam int EXC_TRUNCATED = 5;
  localparam int EXC_VALIDATION = 13;

  // packet features from the model, by packet id and epoch
  class tb_features;
    int gre;
    int format[2];
    int region_end[2];
  endclass

  tb_features features[int][2];

  // hash areas read by the packet's profile, bit per area code, and the current frame's depth
  class tb_hash_use;
    int areas;
    int current_depth;
  endclass

  tb_hash_use hash_uses[int][2];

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
  int iplen;
  int validator;
  int validation;
  bit hash_valid;
  int hash_profile;
  int hash_area;
  int hash_depth;
  bit hash_deeper;
  bit pass_mode;
  bit resumed;
  int resume_stage;
  int resume_cursor;
  int second_len;
  int end_code;

  covergroup cg_framing;
    cp_side: coverpoint side {bins receive = {0}; bins transmit = {1};}
    cp_segment: coverpoint segment {bins segment[] = {[0 : SEGMENTS - 1]};}
    cp_framing: coverpoint framing {
      bins start = {2'b10};
      bins end_of_packet = {2'b01};
      bins start_and_end = {2'b11};
    }
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_framing: cross cp_side, cp_segment, cp_framing, cp_stalled;
  endgroup

  covergroup cg_packet;
    cp_lane: coverpoint lane {bins lane[] = {[0 : SEGMENTS - 1]};}
    cp_exception: coverpoint exception {bins code[] = {[0 : 13]};}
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
    cp_segment: coverpoint segment {bins segment[] = {[0 : SEGMENTS - 1]};}
    cp_l4_first: coverpoint l4_first {bins result[] = {[0 : 3]};}
    cp_l4_second: coverpoint l4_second {bins result[] = {[0 : 3]};}
    cp_ip4_first: coverpoint ip4_first {bins result[] = {[0 : 2]};}
    cp_ip4_second: coverpoint ip4_second {bins result[] = {[0 : 2]};}
    cp_iplen: coverpoint iplen {
      bins none = {0};
      bins good = {1};
      bins bad = {2};
      bins unverified = {3};
    }
    x_l4_segment: cross cp_l4_first, cp_segment;
    x_iplen_segment: cross cp_iplen, cp_segment;
  endgroup

  // walks ended by a validator, as validator code times 16 plus the failing rule
  covergroup cg_validation;
    cp_validator: coverpoint validator {bins validator[] = {[1 : 7]};}
    cp_rule: coverpoint validation {
      bins ipv4_version = {8'h11};
      bins ipv4_ihl = {8'h12};
      bins ipv4_total_length = {8'h13};
      bins ipv4_end = {8'h14};
      bins ipv6_version = {8'h21};
      bins ipv6_source = {8'h22};
      bins ipv6_destination = {8'h23};
      bins ipv6_end = {8'h24};
      bins tcp_offset = {8'h31};
      bins tcp_end = {8'h32};
      bins udp_length = {8'h41};
      bins udp_end = {8'h42};
      bins gre_version = {8'h51};
      bins gre_routing = {8'h52};
      bins vxlan_flag = {8'h61};
      bins vxlan_reserved = {8'h62};
      bins geneve_version = {8'h71};
    }
    cp_lane: coverpoint lane {bins lane[] = {[0 : SEGMENTS - 1]};}
    x_validator_lane: cross cp_validator, cp_lane;
  endgroup

  covergroup cg_hash;
    cp_valid: coverpoint hash_valid {bins none = {0}; bins valid = {1};}
    cp_lane: coverpoint lane {bins lane[] = {[0 : SEGMENTS - 1]};}
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_valid_lane: cross cp_valid, cp_lane;
    x_valid_stalled: cross cp_valid, cp_stalled;
  endgroup

  covergroup cg_hash_profile;
    cp_profile: coverpoint hash_profile {bins profile[] = {[0 : 7]};}
    cp_epoch: coverpoint epoch {bins epoch[] = {[0 : 1]};}
    x_profile_epoch: cross cp_profile, cp_epoch;
  endgroup

  covergroup cg_hash_area;
    cp_area: coverpoint hash_area {
      bins base = {0};
      bins frame0 = {1};
      bins frame1 = {2};
      bins frame2 = {3};
      bins current = {4};
    }
    cp_lane: coverpoint lane {bins lane[] = {[0 : SEGMENTS - 1]};}
    x_area_lane: cross cp_area, cp_lane;
  endgroup

  // a choosing depth above the final depth cannot occur, so the two are not crossed
  covergroup cg_hash_depth;
    cp_depth: coverpoint hash_depth {bins depth[] = {[0 : 2]};}
    cp_deeper: coverpoint hash_deeper {bins same = {0}; bins deeper = {1};}
  endgroup

  covergroup cg_pass;
    cp_mode: coverpoint pass_mode {bins off = {0}; bins on = {1};}
    cp_resumed: coverpoint resumed {bins kept = {0}; bins resumed = {1};}
    cp_end: coverpoint end_code {
      bins passed = {0};
      bins length = {1};
      bins truncated = {2};
      bins other = {3};
    }
    cp_lane: coverpoint lane {bins lane[] = {[0 : SEGMENTS - 1]};}
    x_end_mode: cross cp_end, cp_mode;
    x_resumed_lane: cross cp_resumed, cp_lane;
  endgroup

  // resumed packets only, with the second window length from the sent length
  covergroup cg_resume;
    cp_stage: coverpoint resume_stage {bins stage[] = {[0 : 11]};}
    cp_cursor: coverpoint resume_cursor {
      bins zero = {0};
      bins low = {[1 : 127]};
      bins middle = {[128 : 239]};
      bins near_edge = {[240 : 254]};
      bins last_byte = {255};
      bins window_end = {256};
    }
    cp_second_len: coverpoint second_len {
      bins one = {1};
      bins short = {[2 : 63]};
      bins long = {[64 : 255]};
      bins full = {256};
    }
    cp_end: coverpoint end_code {
      bins passed = {0};
      bins length = {1};
      bins truncated = {2};
      bins other = {3};
    }
    cp_lane: coverpoint lane {bins lane[] = {[0 : SEGMENTS - 1]};}
    cp_stalled: coverpoint stalled {bins free = {0}; bins stalled = {1};}
    x_end_lane: cross cp_end, cp_lane;
    x_end_stalled: cross cp_end, cp_stalled;
    x_cursor_lane: cross cp_cursor, cp_lane;
  endgroup

  cg_framing framing_cover = new;
  cg_packet packet_cover = new;
  cg_gre gre_cover = new;
  cg_tlv tlv_cover = new;
  cg_commit commit_cover = new;
  cg_checksum checksum_cover = new;
  cg_validation validation_cover = new;
  cg_hash hash_cover = new;
  cg_hash_profile hash_profile_cover = new;
  cg_hash_area hash_area_cover = new;
  cg_hash_depth hash_depth_cover = new;
  cg_pass pass_cover = new;
  cg_resume resume_cover = new;

  // beats at both ports
  always @(posedge clk) begin
    stall_history[cycle%HISTORY] <= stalls;
    if (rst_n && !advance) stalls <= stalls + 1;
    if (rst_n && s_axis_tvalid) sample_framing(0, s_axis_tsop, s_axis_teop, !advance);
    if (rst_n && m_axis_tvalid) sample_framing(1, m_axis_tsop, m_axis_teop, !m_axis_tready);
  end

  function automatic void sample_framing(int port_side, logic [SEGMENTS-1:0] sop,
                                         logic [SEGMENTS-1:0] eop, bit held);
    for (int s = 0; s < SEGMENTS; s++) begin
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

  // H <id> <epoch> <area bits> <current-frame depth or ->
  function automatic void note_hash(string fields[$]);
    tb_hash_use item = new();
    if (fields.size() != 5 || !is_decimal(fields[1]) || !is_decimal(fields[2]) || !is_hex(fields[3])) begin
      fail($sformatf("unparsed hash cover line, %0d fields", fields.size()));
      return;
    end
    item.areas = fields[3].atohex();
    if (fields[4] == "-") item.current_depth = NO_VALUE;
    else if (is_decimal(fields[4])) item.current_depth = fields[4].atoi();
    else begin
      fail($sformatf("unparsed hash cover depth %s", fields[4]));
      return;
    end
    hash_uses[fields[1].atoi()][fields[2].atoi()&1] = item;
  endfunction

  function automatic void sample_hash(int id, logic [STATUS_BITS-1:0] status);
    hash_valid = status[ST_HASH_VALID];
    hash_cover.sample();
    if (!hash_valid) return;
    hash_profile = int'(status[ST_HASH_PROF+:3]);
    hash_profile_cover.sample();
    if (!hash_uses.exists(id) || hash_uses[id][epoch] == null) return;
    for (int a = 0; a < HASH_AREAS; a++) begin
      if (!hash_uses[id][epoch].areas[a]) continue;
      hash_area = a;
      hash_area_cover.sample();
    end
    if (hash_uses[id][epoch].current_depth != NO_VALUE) begin
      hash_depth = hash_uses[id][epoch].current_depth;
      hash_deeper = depth > hash_depth;
      hash_depth_cover.sample();
    end
  endfunction

  function automatic void sample_pass(logic [STATUS_BITS-1:0] status, longint admit_cycle);
    int sent = tb_top.u_monitor.open_packet.data.size();
    pass_mode = predict_pass(admit_cycle);
    resumed = status[ST_RESUMED];
    case (exception)
      0: end_code = 0;
      EXC_LENGTH: end_code = 1;
      EXC_TRUNCATED: end_code = 2;
      default: end_code = 3;
    endcase
    pass_cover.sample();
    if (!resumed) return;
    resume_stage = int'(status[ST_RESUMED+1+:4]);
    resume_cursor = int'(status[ST_RESUMED+5+:9]);
    second_len = sent - resume_cursor;
    if (second_len > 256) second_len = 256;
    resume_cover.sample();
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
    if (exception == EXC_VALIDATION) begin
      validator = int'(status[ST_VALIDATOR+:3]);
      validation = 16 * validator + int'(status[ST_RULE+:4]);
      validation_cover.sample();
    end
    sample_hash(id, status);
    sample_pass(status, admit_cycle);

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
  function automatic void sample_checksum(int s, int l4, int iplen_seen,
                                         logic [STATUS_BITS-1:0] status);
    segment = s;
    l4_first = l4 & 3;
    l4_second = (l4 >> 2) & 3;
    iplen = iplen_seen;
    ip4_first = int'(status[321:320]);
    ip4_second = int'(status[323:322]);
    checksum_cover.sample();
  endfunction

endmodule
