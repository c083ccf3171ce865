module tb_tlv;
  import rpe_pkg::*;

  localparam int SEED = 11;
  localparam int RANDOM_REGIONS = 6000;
  localparam int MAX_TX = 16384;
  localparam int LAT = LAT_TLV_ENGINE;
  localparam int BYTES = TLV_REGION_BYTES;
  localparam logic [7:0] SOURCE_KIND = 8'h3e;

  typedef enum int {
    FORMAT_IPV6,
    FORMAT_TCP,
    FORMAT_GENEVE,
    FORMAT_RANDOM
  } format_e;

  typedef enum int {
    ERROR_CUT,
    ERROR_PAST_END,
    ERROR_SHORT
  } error_e;

  typedef struct {
    logic [WINDOW_W-1:0] window;
    region_t             region;
    tlv_prof_t           prof;
    logic                check;
  } tx_t;

  typedef struct packed {
    logic                      source_fail;
    logic                      source_edge;
    exc_e                      exc;
    logic [BYTES-1:0]          starts;
    record_t [TLV_RECORDS-1:0] records;
  } walk_t;

  logic             clk;
  logic             rst_n;
  logic             advance;
  logic             [WINDOW_W-1:0] window;
  region_t          region;
  tlv_prof_t        prof;
  tlv_result_t      result;
  logic [BYTES-1:0] starts;

  tx_t              stimulus   [$];
  walk_t            expected   [MAX_TX];
  logic             checkable  [MAX_TX];
  int               pipe       [LAT];
  int               id_in;
  int               sent;
  int               compared;
  int               lost;
  int               errors;
  int               cycles;
  int               stalls;
  int               resets;
  int               exc_seen   [3];
  int               start_hist [TLV_RECORDS + 2];
  int               records_seen;
  int               source_fails;
  int               source_edges;
  int               assert_fails;

  walk_t            want;
  logic             want_valid;
  logic             want_check;

  rpe_tlv #(
      .REGION_BYTES(BYTES)
  ) u_tlv (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .window (window),
      .region (region),
      .prof   (prof),
      .result (result),
      .starts (starts)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // serial walk

  function automatic logic [7:0] region_byte(input logic [WINDOW_W-1:0] win, input region_t reg_in,
                                             input int index);
    int place;
    place = int'(reg_in.offset) + index;
    return place < WINDOW_BYTES ? win[8*place+:8] : 8'h00;
  endfunction

  function automatic walk_t serial_walk(input logic [WINDOW_W-1:0] win, input region_t reg_in,
                                        input tlv_prof_t pro);
    walk_t out;
    int    size;
    int    limit;
    int    least;
    int    header;
    int    p;
    int    n;
    int    tlv_len;
    logic [7:0] value;
    logic [7:0] tlv_type;
    out = '0;
    out.exc = EXC_NONE;
    size = int'(reg_in.length);
    limit = (pro.count_limit == 0 || pro.count_limit > 16) ? 16 : int'(pro.count_limit);
    least = pro.min_tlv == 0 ? 1 : int'(pro.min_tlv);
    header = (pro.type_off > pro.len_off ? int'(pro.type_off) : int'(pro.len_off)) + 1;
    p = 0;
    n = 0;
    while (p < size) begin
      if (p < BYTES) out.starts[p] = 1'b1;
      n++;
      if (n > limit) begin
        out.exc = EXC_TLV_LIMIT;
        break;
      end
      value = region_byte(win, reg_in, p);
      if (pro.pad1_enable && value == pro.pad1_type) begin
        p++;
        continue;
      end
      if (pro.end_enable && value == pro.end_type) break;
      if (p + header > size) begin
        out.exc = EXC_TLV_LENGTH;
        break;
      end
      value = region_byte(win, reg_in, p + int'(pro.len_off)) & pro.len_mask;
      tlv_len = int'(value) * int'(pro.len_mult) + int'(pro.len_add);
      if (tlv_len < least || p + tlv_len > size) begin
        out.exc = EXC_TLV_LENGTH;
        break;
      end
      tlv_type = region_byte(win, reg_in, p + int'(pro.type_off)) & pro.type_mask;
      for (int t = 0; t < TLV_TYPES; t++) begin
        if (pro.types[t].enable && pro.types[t].tlv_type == tlv_type) begin
          if (int'(pro.types[t].src_off) + int'(pro.types[t].len_m1) + 1 > tlv_len) begin
            out.exc = EXC_TLV_LENGTH;
            out.source_fail = 1'b1;
            break;
          end
          out.source_edge |= int'(pro.types[t].src_off) + int'(pro.types[t].len_m1) + 1 == tlv_len;
          out.records[n-1].valid = 1'b1;
          out.records[n-1].frame = pro.types[t].frame;
          out.records[n-1].depth = reg_in.depth;
          out.records[n-1].md_off = pro.types[t].md_off;
          out.records[n-1].len_m1 = pro.types[t].len_m1;
          out.records[n-1].immediate = 1'b0;
          out.records[n-1].source = MD_IMM_W'(int'(reg_in.offset) + p + int'(pro.types[t].src_off));
          break;
        end
      end
      if (out.exc != EXC_NONE) break;
      p += tlv_len;
    end
    return out;
  endfunction

  // profiles

  function automatic tlv_prof_t random_types(input tlv_prof_t pro, input logic [7:0] common[$]);
    for (int t = 0; t < TLV_TYPES; t++) begin
      pro.types[t].enable = ($urandom % 4) != 0;
      pro.types[t].tlv_type = ($urandom % 3) != 0 && common.size() > 0 ?
          common[$urandom % common.size()] : 8'($urandom);
      pro.types[t].frame = 1'($urandom);
      pro.types[t].md_off = MD_OFF_W'($urandom);
      // sources mostly inside short TLVs, some past any TLV
      case ($urandom % 8)
        0: begin
          pro.types[t].len_m1  = MD_LEN_W'($urandom);
          pro.types[t].src_off = 8'($urandom);
        end
        1: begin
          pro.types[t].len_m1  = MD_LEN_W'($urandom);
          pro.types[t].src_off = 8'($urandom % 16);
        end
        default: begin
          pro.types[t].len_m1  = MD_LEN_W'($urandom % 4);
          pro.types[t].src_off = 8'($urandom % 4);
        end
      endcase
    end
    return pro;
  endfunction

  function automatic logic [4:0] random_limit();
    int pick;
    pick = $urandom % 10;
    if (pick < 6) return 5'd16;
    if (pick == 6) return 5'd0;
    if (pick == 7) return 5'($urandom % 16);
    return 5'(17 + $urandom % 15);
  endfunction

  function automatic tlv_prof_t profile(input format_e format);
    tlv_prof_t pro;
    logic [7:0] common[$];
    pro = '0;
    case (format)
      FORMAT_IPV6: begin
        pro.pad1_enable = 1'b1;
        pro.pad1_type = 8'h00;
        pro.len_off = 2'd1;
        pro.type_mask = 8'hff;
        pro.len_mask = 8'hff;
        pro.len_mult = 4'd1;
        pro.len_add = 8'd2;
        pro.min_tlv = 3'd2;
        common = '{8'h01, 8'h05, 8'hc2, 8'h1e};
      end
      FORMAT_TCP: begin
        pro.pad1_enable = 1'b1;
        pro.pad1_type = 8'h01;
        pro.end_enable = 1'b1;
        pro.end_type = 8'h00;
        pro.len_off = 2'd1;
        pro.type_mask = 8'hff;
        pro.len_mask = 8'hff;
        pro.len_mult = 4'd1;
        pro.min_tlv = 3'd2;
        common = '{8'h02, 8'h03, 8'h04, 8'h05, 8'h08};
      end
      FORMAT_GENEVE: begin
        pro.type_off = 2'd2;
        pro.type_mask = 8'h7f;
        pro.len_off = 2'd3;
        pro.len_mask = 8'h1f;
        pro.len_mult = 4'd4;
        pro.len_add = 8'd4;
        pro.min_tlv = 3'd4;
        common = '{8'h01, 8'h02, 8'h7f};
      end
      default: begin
        pro.pad1_enable = 1'($urandom);
        pro.pad1_type = 8'($urandom % 4);
        pro.end_enable = 1'($urandom);
        pro.end_type = 8'($urandom % 4);
        pro.type_off = 2'($urandom);
        pro.type_mask = ($urandom % 2) != 0 ? 8'hff : 8'($urandom);
        pro.len_off = 2'($urandom);
        pro.len_mask = ($urandom % 2) != 0 ? 8'h0f : 8'($urandom);
        pro.len_mult = 4'($urandom);
        pro.len_add = 8'($urandom % 8);
        pro.min_tlv = 3'($urandom);
        common = '{8'h00, 8'h01, 8'h02, 8'h03};
      end
    endcase
    pro.count_limit = random_limit();
    return random_types(pro, common);
  endfunction

  // region bytes

  function automatic void push_random(ref logic [7:0] data[$], input int count);
    for (int i = 0; i < count; i++) data.push_back(8'($urandom));
  endfunction

  // one well-formed TLV of total length size, with an 8-bit length field
  function automatic void push_tlv(ref logic [7:0] data[$], input format_e format, input int size,
                                   input logic [7:0] kind);
    case (format)
      FORMAT_IPV6: begin
        data.push_back(kind);
        data.push_back(8'(size - 2));
        push_random(data, size - 2);
      end
      FORMAT_TCP: begin
        data.push_back(kind);
        data.push_back(8'(size));
        push_random(data, size - 2);
      end
      default: begin
        push_random(data, 2);
        data.push_back(kind | 8'($urandom % 2) << 7);
        data.push_back(8'($urandom % 8) << 5 | 8'(size / 4 - 1));
        push_random(data, size - 4);
      end
    endcase
  endfunction

  // half of the kinds are ones the profiles name, to make records
  function automatic logic [7:0] option_kind(input format_e format);
    logic [7:0] ipv6_kinds[4] = '{8'h01, 8'h05, 8'hc2, 8'h1e};
    logic [7:0] tcp_kinds[5] = '{8'h02, 8'h03, 8'h04, 8'h05, 8'h08};
    logic [7:0] geneve_kinds[3] = '{8'h01, 8'h02, 8'h7f};
    logic       named;
    named = ($urandom % 2) != 0;
    case (format)
      FORMAT_IPV6: return named ? ipv6_kinds[$urandom % 4] : 8'(2 + $urandom % 254);
      FORMAT_TCP: return named ? tcp_kinds[$urandom % 5] : 8'(2 + $urandom % 254);
      default: return named ? geneve_kinds[$urandom % 3] : 8'($urandom % 128);
    endcase
  endfunction

  function automatic int option_size(input format_e format, input int room);
    int size;
    if (format == FORMAT_GENEVE) begin
      size = 4 * (1 + $urandom % 4);
      return size > room ? (room / 4) * 4 : size;
    end
    size = 2 + $urandom % 10;
    return size > room ? room : size;
  endfunction

  // a well-formed list of about count TLVs filling size bytes
  function automatic void push_list(ref logic [7:0] data[$], input format_e format, input int size,
                                    input int count);
    int stop;
    stop = data.size() + size;
    for (int k = 0; data.size() < stop; k++) begin
      int room;
      room = stop - data.size();
      if (format == FORMAT_GENEVE) begin
        push_tlv(data, format, k >= count - 1 ? room : option_size(format, room), option_kind(format));
      end else if (room == 1 || ($urandom % 3) == 0) begin
        data.push_back(format == FORMAT_TCP ? 8'h01 : 8'h00);
      end else if (k >= count - 1) begin
        push_tlv(data, format, room, option_kind(format));
      end else begin
        push_tlv(data, format, option_size(format, room), option_kind(format));
      end
    end
  endfunction

  // filler of length size made of at most four TLVs
  function automatic void push_filler(ref logic [7:0] data[$], input format_e format, input int size);
    int pads;
    if (format == FORMAT_GENEVE) begin
      while (size > 0) begin
        int piece;
        piece = size > 128 ? 128 : size;
        push_tlv(data, format, piece, option_kind(format));
        size -= piece;
      end
      return;
    end
    pads = size < 2 ? size : $urandom % 3;
    for (int i = 0; i < pads; i++) data.push_back(format == FORMAT_TCP ? 8'h01 : 8'h00);
    if (size - pads >= 2) push_tlv(data, format, size - pads, option_kind(format));
    else if (size - pads == 1) data.push_back(format == FORMAT_TCP ? 8'h01 : 8'h00);
  endfunction

  // the error is placed at byte position of the region
  function automatic void push_error(ref logic [7:0] data[$], input format_e format, input error_e error,
                                     input int position, input int size);
    int header;
    int room;
    header = format == FORMAT_GENEVE ? 4 : 2;
    push_filler(data, format, position);
    room = size - position;
    case (error)
      ERROR_CUT: begin
        for (int i = 0; i < room; i++) data.push_back(i == 0 ? option_kind(format) : 8'($urandom));
      end
      ERROR_PAST_END: begin
        if (format == FORMAT_GENEVE) begin
          push_random(data, 2);
          data.push_back(option_kind(format));
          data.push_back(8'(((room + 3) / 4 + $urandom % 4 > 31 ? 31 : (room + 3) / 4 + $urandom % 4)));
        end else begin
          data.push_back(option_kind(format));
          data.push_back(format == FORMAT_TCP ? 8'(room + 1 + $urandom % 8) : 8'(room - 1 + $urandom % 8));
        end
        push_random(data, room - header);
      end
      default: begin
        data.push_back(option_kind(format));
        data.push_back(8'($urandom % 2));
        push_random(data, room - 2);
      end
    endcase
  endfunction

  function automatic tx_t make_tx(input format_e format, input logic [7:0] data[$], input logic check,
                                  input int at = -1);
    tx_t tx;
    int  offset;
    for (int i = 0; i < WINDOW_BYTES; i++) tx.window[8*i+:8] = 8'($urandom);
    offset = WINDOW_BYTES - data.size() > 0 ? $urandom % (WINDOW_BYTES - data.size() + 1) : 0;
    if (at >= 0) offset = at;
    for (int i = 0; i < data.size(); i++) tx.window[8*(offset+i)+:8] = data[i];
    tx.region = '0;
    tx.region.valid = 1'b1;
    tx.region.prof = TLV_PROF_W'($urandom);
    tx.region.offset = 8'(offset);
    tx.region.length = 9'(data.size());
    tx.region.node_id = NODE_W'($urandom);
    tx.region.cursor = CURSOR_W'($urandom % WINDOW_BYTES);
    tx.region.depth = DEPTH_W'($urandom % 3);
    tx.prof = profile(format);
    tx.check = check;
    return tx;
  endfunction

  // junk on the inputs between regions
  function automatic logic [WINDOW_W-1:0] idle_window();
    logic [WINDOW_W-1:0] win;
    for (int i = 0; i < WINDOW_W / 32; i++) win[32*i+:32] = $urandom;
    return win;
  endfunction

  function automatic region_t idle_region();
    region_t junk;
    junk = region_t'({$urandom, $urandom});
    junk.valid = 1'b0;
    return junk;
  endfunction

  // type entries whose sources lie in the first two bytes of any TLV
  function automatic tlv_prof_t short_sources(input tlv_prof_t pro);
    for (int t = 0; t < TLV_TYPES; t++) begin
      pro.types[t].src_off = 8'd0;
      pro.types[t].len_m1  = MD_LEN_W'($urandom % 2);
    end
    return pro;
  endfunction

  // the lowest matching entry for SOURCE_KIND takes count source bytes from TLV byte first. a
  // later entry of the same type, whose source always fits, must be ignored
  function automatic tlv_prof_t source_entry(input tlv_prof_t pro, input int first, input int count);
    int index;
    index = $urandom % (TLV_TYPES - 1);
    for (int t = 0; t < index; t++) begin
      if (pro.types[t].tlv_type == SOURCE_KIND) pro.types[t].enable = 1'b0;
    end
    pro.types[index].enable = 1'b1;
    pro.types[index].tlv_type = SOURCE_KIND;
    pro.types[index].len_m1 = MD_LEN_W'(count - 1);
    pro.types[index].src_off = 8'(first);
    pro.types[index+1].enable = 1'b1;
    pro.types[index+1].tlv_type = SOURCE_KIND;
    pro.types[index+1].len_m1 = '0;
    pro.types[index+1].src_off = '0;
    return pro;
  endfunction

  // a source of up to 16 bytes that ends at TLV byte source_end
  function automatic tlv_prof_t source_ending(input tlv_prof_t pro, input int source_end);
    int count;
    count = 1 + $urandom % (source_end < 16 ? source_end : 16);
    return source_entry(pro, source_end - count, count);
  endfunction

  // stimulus list

  task automatic directed();
    logic [7:0] data[$];
    format_e format;
    tx_t tx;
    for (int f = 0; f < 3; f++) begin
      format = format_e'(f);

      // pad and end-of-list at every position, then errors at every position
      for (int position = 0; position < BYTES; position++) begin
        for (int tail = 0; tail < 2; tail++) begin
          if (format == FORMAT_GENEVE) break;
          data = {};
          push_filler(data, format, position);
          if (tail == 0 || format == FORMAT_IPV6) data.push_back(format == FORMAT_TCP ? 8'h01 : 8'h00);
          else data.push_back(8'h00);
          if (data.size() < BYTES) push_list(data, format, $urandom % (BYTES - data.size() + 1), 3);
          tx = make_tx(format, data, 1'b1);
          tx.prof = short_sources(tx.prof);
          tx.prof.count_limit = 5'd16;
          stimulus.push_back(tx);
        end
        for (int e = ERROR_CUT; e <= ERROR_SHORT; e++) begin
          int size;
          if (format == FORMAT_GENEVE && position % 4 != 0) break;
          if (e == ERROR_SHORT && format != FORMAT_TCP) continue;
          if (e == ERROR_CUT) size = position + 1 + $urandom % (format == FORMAT_GENEVE ? 3 : 1);
          else size = position + (format == FORMAT_GENEVE ? 4 : 2) + $urandom % 8;
          if (size > BYTES) continue;
          data = {};
          push_error(data, format, error_e'(e), position, size);
          tx = make_tx(format, data, 1'b1);
          tx.prof = short_sources(tx.prof);
          tx.prof.count_limit = 5'd16;
          stimulus.push_back(tx);
        end
      end

      // 15, 16 and 17 TLVs, and every count limit
      for (int count = 15; count <= 17; count++) begin
        for (int limit = 0; limit < 32; limit += (limit < 18 ? 1 : 7)) begin
          data = {};
          if (format == FORMAT_GENEVE) begin
            for (int k = 0; k < count && data.size() + 4 <= BYTES; k++) push_tlv(data, format, 4, 8'h01);
          end else begin
            for (int k = 0; k < count - 1; k++) data.push_back(format == FORMAT_TCP ? 8'h01 : 8'h00);
            if (format == FORMAT_TCP && limit % 2 == 0) data.push_back(8'h00);
            else push_tlv(data, format, 2 + $urandom % 6, option_kind(format));
          end
          tx = make_tx(format, data, 1'b1);
          tx.prof = short_sources(tx.prof);
          tx.prof.count_limit = 5'(limit);
          stimulus.push_back(tx);
        end
      end

      // a TLV at every position whose source ends one byte before, at and one byte past its end
      for (int position = 0; position < BYTES; position++) begin
        int least;
        least = format == FORMAT_GENEVE ? 4 : 2;
        if (format == FORMAT_GENEVE && position % 4 != 0) continue;
        if (BYTES - position < least) continue;
        for (int past = -1; past <= 1; past++) begin
          int size;
          data = {};
          push_filler(data, format, position);
          size = option_size(format, BYTES - position);
          push_tlv(data, format, size, SOURCE_KIND);
          if (data.size() < BYTES) push_list(data, format, $urandom % (BYTES - data.size() + 1), 3);
          tx = make_tx(format, data, 1'b1);
          tx.prof = source_ending(short_sources(tx.prof), size + past);
          tx.prof.count_limit = 5'd16;
          stimulus.push_back(tx);
        end
      end

      // an 8-byte TLV at window bytes 248 to 255, with its source at TLV bytes 0, 1 and 4
      for (int shift = 0; shift < 3; shift++) begin
        data = {};
        push_filler(data, format, 4 * ($urandom % 8));
        push_tlv(data, format, 8, SOURCE_KIND);
        tx = make_tx(format, data, 1'b1, WINDOW_BYTES - data.size());
        tx.prof = source_entry(short_sources(tx.prof), shift == 2 ? 4 : shift, 8);
        tx.prof.count_limit = 5'd16;
        stimulus.push_back(tx);
      end

      // a source failure at TLV j against a limit of j - 1 to j + 1
      for (int j = 1; j < 12; j++) begin
        for (int limit = j - 1; limit <= j + 1; limit++) begin
          if (limit < 1) continue;
          data = {};
          for (int k = 0; k < j; k++) begin
            if (format == FORMAT_GENEVE) push_tlv(data, format, 4, 8'h01);
            else data.push_back(format == FORMAT_TCP ? 8'h01 : 8'h00);
          end
          push_tlv(data, format, 4, SOURCE_KIND);
          for (int k = 0; k < 3; k++) push_tlv(data, format, 4, 8'h01);
          tx = make_tx(format, data, 1'b1);
          tx.prof = source_ending(short_sources(tx.prof), 5);
          tx.prof.count_limit = 5'(limit);
          stimulus.push_back(tx);
        end
      end
    end
  endtask

  task automatic random_regions();
    logic [7:0] data[$];
    format_e format;
    int size;
    int pick;
    for (int i = 0; i < RANDOM_REGIONS; i++) begin
      format = format_e'($urandom % 4);
      pick = $urandom % 20;
      size = pick == 0 ? BYTES : 1 + $urandom % BYTES;
      if (format == FORMAT_GENEVE && pick != 0 && ($urandom % 4) != 0) size = 4 * (1 + $urandom % (BYTES / 4));
      data = {};
      if (format == FORMAT_RANDOM || ($urandom % 8) == 0) begin
        push_random(data, size);
      end else begin
        push_list(data, format, size, 1 + $urandom % 18);
        if (($urandom % 3) == 0) data[$urandom % data.size()] = ($urandom % 2) != 0 ? 8'($urandom % 4) : 8'($urandom);
      end
      stimulus.push_back(make_tx(format, data, data.size() <= BYTES));
    end
  endtask

  // scoreboard

  always_comb begin
    want = '0;
    want_valid = 1'b0;
    want_check = 1'b0;
    if (pipe[LAT-1] >= 0) begin
      want = expected[pipe[LAT-1]];
      want_valid = 1'b1;
      want_check = checkable[pipe[LAT-1]];
    end
  end

  function automatic logic record_match(input record_t got, input record_t need);
    if (!need.valid) return !got.valid;
    if (!need.frame) got.depth = need.depth;
    return got == need;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (result.valid !== want_valid) begin
        if (errors < 10) $display("cycle %0d: result.valid %b, expected %b", cycles, result.valid, want_valid);
        errors++;
      end else if (want_valid && want_check) begin
        logic bad;
        bad = result.exc !== want.exc || starts !== want.starts;
        for (int r = 0; r < TLV_RECORDS; r++) bad |= !record_match(result.records[r], want.records[r]);
        if (bad) begin
          if (errors < 10) begin
            $display("cycle %0d region %0d: exc %0d/%0d starts %h/%h", cycles, pipe[LAT-1], result.exc,
                     want.exc, starts, want.starts);
            for (int r = 0; r < TLV_RECORDS; r++) begin
              if (!record_match(result.records[r], want.records[r])) begin
                $display("  record %0d %h/%h", r, result.records[r], want.records[r]);
              end
            end
          end
          errors++;
        end
      end
    end
  end

  // starts equal the serial walk's start set whenever a checked result is valid
  assert property (@(posedge clk) disable iff (!rst_n) (result.valid && want_valid && want_check) |->
                   starts == want.starts)
  else begin
    if (assert_fails == 0) $display("cycle %0d: starts assertion, %h against %h", cycles, starts, want.starts);
    assert_fails++;
  end

  // drive and track, with stalls and bubbles
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      for (int k = 0; k < LAT; k++) begin
        if (pipe[k] >= 0) lost++;
        pipe[k] <= -1;
      end
      advance <= 1'($urandom);
    end else begin
      if (advance) begin
        if (pipe[LAT-1] >= 0) compared++;
        pipe[0] <= region.valid ? id_in : -1;
        for (int k = 1; k < LAT; k++) pipe[k] <= pipe[k-1];
        if (stimulus.size() > 0 && ($urandom % 6) != 0) begin
          tx_t   tx;
          walk_t outcome;
          tx = stimulus.pop_front();
          outcome = serial_walk(tx.window, tx.region, tx.prof);
          expected[sent % MAX_TX] = outcome;
          checkable[sent % MAX_TX] = tx.check;
          if (tx.check) begin
            exc_seen[outcome.exc == EXC_NONE ? 0 : outcome.exc == EXC_TLV_LENGTH ? 1 : 2]++;
            start_hist[$countones(outcome.starts) > TLV_RECORDS ? TLV_RECORDS + 1 : $countones(outcome.starts)]++;
            for (int r = 0; r < TLV_RECORDS; r++) records_seen += int'(outcome.records[r].valid);
            source_fails += int'(outcome.source_fail);
            source_edges += int'(outcome.source_edge);
          end
          window <= tx.window;
          region <= tx.region;
          prof <= tx.prof;
          id_in <= sent % MAX_TX;
          sent <= sent + 1;
        end else begin
          window <= idle_window();
          region <= idle_region();
          prof <= profile(FORMAT_RANDOM);
          id_in <= -1;
        end
      end else begin
        stalls <= stalls + 1;
      end
      advance <= ($urandom % 4) != 0;
    end
  end

  initial begin
    int total;
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(SEED + seed - 1));
    directed();
    random_regions();
    total = stimulus.size();
    $display("%0d regions queued", total);

    errors = 0;
    cycles = 0;
    stalls = 0;
    resets = 0;
    sent = 0;
    compared = 0;
    lost = 0;
    records_seen = 0;
    source_fails = 0;
    source_edges = 0;
    assert_fails = 0;
    exc_seen = '{default: 0};
    start_hist = '{default: 0};
    id_in = -1;
    region = '0;
    window = '0;
    prof = '0;
    for (int k = 0; k < LAT; k++) pipe[k] = -1;
    rst_n = 1'b0;
    advance = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // two resets in mid-traffic, one held for a single cycle
    while ((stimulus.size() > 0 || compared + lost < sent) && cycles < 20 * total + 1000) begin
      @(posedge clk);
      if ((resets == 0 && sent > total / 3) || (resets == 1 && sent > 2 * total / 3)) begin
        rst_n <= 1'b0;
        repeat (resets == 0 ? 2 : 1) @(posedge clk);
        rst_n <= 1'b1;
        resets++;
      end
    end
    repeat (2 * LAT) @(posedge clk);

    $display("%0d regions sent, %0d compared, %0d lost to reset, %0d cycles, %0d stalled", sent,
             compared, lost, cycles, stalls);
    $display("outcomes: %0d none, %0d TLV_LENGTH, %0d TLV_LIMIT, %0d records", exc_seen[0], exc_seen[1],
             exc_seen[2], records_seen);
    $display("%0d source bound failures, %0d regions with a source ending at its TLV end", source_fails,
             source_edges);
    if (source_fails == 0 || source_edges == 0) begin
      $display("TEST unit_tlv FAIL source bound cases not reached");
      $fatal(1);
    end
    for (int k = 1; k <= TLV_RECORDS + 1; k++) begin
      if (start_hist[k] == 0) begin
        $display("TEST unit_tlv FAIL no region with %0d starts", k);
        $fatal(1);
      end
    end
    if (errors != 0 || assert_fails != 0) begin
      $display("TEST unit_tlv FAIL %0d mismatches, %0d assertion failures", errors, assert_fails);
      $fatal(1);
    end
    if (compared + lost != sent || stimulus.size() != 0) begin
      $display("TEST unit_tlv FAIL %0d of %0d regions never left the engine", sent - compared - lost, sent);
      $fatal(1);
    end
    $display("TEST unit_tlv PASS");
    $finish;
  end

  // mutant runs end at the first mismatch
  bit stop_on_failure = $test$plusargs("stop_on_failure");

  always @(posedge clk) begin
    if (stop_on_failure && (errors != 0 || assert_fails != 0)) begin
      $display("TEST unit_tlv FAIL stopped at the first mismatch");
      $fatal(1);
    end
  end

endmodule
