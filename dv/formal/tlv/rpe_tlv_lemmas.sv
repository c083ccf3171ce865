module rpe_tlv_lemmas
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES,
    parameter int PTR_W = $clog2(REGION_BYTES + 1),
    parameter int LIMIT_W = $clog2(TLV_RECORDS + 1),
    parameter int SOURCE_END_W = 9
) (
    input logic                                     clk,
    input logic                                     advance,
    input logic      [             WINDOW_W-1:0]    window,
    input region_t                                  region,
    input tlv_prof_t                                prof,
    input logic      [         REGION_BYTES-1:0][7:0] bytes_c1,
    input logic      [                PTR_W-1:0]    region_end_c1,
    input logic      [                      2:0]    header_bytes_c1,
    input logic      [                      2:0]    min_length_c1,
    input logic      [              LIMIT_W-1:0]    limit_c1,
    input logic      [            TLV_TYPES-1:0][SOURCE_END_W-1:0] source_end_c1,
    input logic                                     valid_1,
    input logic      [         REGION_BYTES-1:0][7:0] bytes_1,
    input logic      [                PTR_W-1:0]    region_end_1,
    input tlv_prof_t                                prof_1,
    input logic      [                      2:0]    header_bytes_1,
    input logic      [                      2:0]    min_length_1,
    input logic      [            TLV_TYPES-1:0][SOURCE_END_W-1:0] source_end_1,
    input logic      [                      7:0]    offset_1,
    input logic      [              DEPTH_W-1:0]    depth_1,
    input logic      [              LIMIT_W-1:0]    limit_1,
    input logic      [           REGION_BYTES:0][PTR_W-1:0] jump_c2,
    input logic      [         REGION_BYTES-1:0]    error_c2,
    input record_t   [         REGION_BYTES-1:0]    records_c2,
    input logic                                     valid_2,
    input logic                                     first_2,
    input logic      [           REGION_BYTES:0][PTR_W-1:0] jump_2,
    input logic      [         REGION_BYTES-1:0]    error_2,
    input record_t   [         REGION_BYTES-1:0]    records_2,
    input logic      [              LIMIT_W-1:0]    limit_2,
    input logic      [         REGION_BYTES-1:0]    reached_c3,
    input logic      [           REGION_BYTES:0][PTR_W-1:0] jump_c3,
    input logic                                     valid_3,
    input logic      [         REGION_BYTES-1:0]    reached_3,
    input logic      [           REGION_BYTES:0][PTR_W-1:0] jump_3,
    input logic      [         REGION_BYTES-1:0]    error_3,
    input record_t   [         REGION_BYTES-1:0]    records_3,
    input logic      [              LIMIT_W-1:0]    limit_3,
    input logic      [         REGION_BYTES-1:0]    reached_c4,
    input logic      [           REGION_BYTES:0][PTR_W-1:0] jump_c4,
    input logic                                     valid_4,
    input logic      [         REGION_BYTES-1:0]    reached_4,
    input logic      [           REGION_BYTES:0][PTR_W-1:0] jump_4,
    input logic      [         REGION_BYTES-1:0]    error_4,
    input record_t   [         REGION_BYTES-1:0]    records_4,
    input logic      [              LIMIT_W-1:0]    limit_4,
    input logic      [         REGION_BYTES-1:0]    reached_c5,
    input logic                                     valid_5,
    input logic      [         REGION_BYTES-1:0]    reached_5,
    input logic      [         REGION_BYTES-1:0]    error_5,
    input record_t   [         REGION_BYTES-1:0]    records_5,
    input logic      [              LIMIT_W-1:0]    limit_5,
    input logic      [         REGION_BYTES-1:0]    starts_c6,
    input exc_e                                     exc_c6,
    input record_t   [          TLV_RECORDS-1:0]    records_c6
);

  localparam int LENGTH_W = 13;
  // 255 x 15 + 255 fits in 12 bits, so the length is exact at that width
  localparam int PRODUCT_W = 12;
  localparam int SOURCE_W = 16;
  localparam logic [PTR_W-1:0] TERMINAL = PTR_W'(REGION_BYTES);
  localparam int COUNT_W = $clog2(REGION_BYTES + 1) + 1;

  typedef logic [REGION_BYTES:0][PTR_W-1:0] table_t;
  typedef logic [REGION_BYTES-1:0] set_t;

  // the cycle lemmas hold for every value of the registers, so they are checked in the first
  // cycle only, where the registers without reset are free. the carry lemma assumes its
  // invariants there and checks them one clock edge later
  logic lemma_step = 1'b1;

  always_ff @(posedge clk) lemma_step <= 1'b0;

  // a byte index or output slot the solver picks freely, held from cycle to cycle
  logic [7:0] probe;

  always_ff @(posedge clk) probe <= probe;

  // position table shape
  function automatic logic rising(table_t jump);
    rising = jump[REGION_BYTES] == TERMINAL;
    for (int p = 0; p < REGION_BYTES; p++) begin
      if (jump[p] <= PTR_W'(p) || jump[p] > TERMINAL) rising = 1'b0;
    end
  endfunction

  // the table followed serially
  function automatic table_t power(table_t jump, int steps);
    logic [PTR_W-1:0] q;
    for (int p = 0; p <= REGION_BYTES; p++) begin
      q = PTR_W'(p);
      for (int s = 0; s < steps; s++) q = jump[q];
      power[p] = q;
    end
  endfunction

  // positions met in the first steps of the walk from 0
  function automatic set_t orbit(table_t jump, logic first, int steps);
    logic [PTR_W-1:0] q;
    orbit = '0;
    q = '0;
    for (int s = 0; s < steps; s++) begin
      if (first && q < TERMINAL) orbit[q] = 1'b1;
      q = jump[q];
    end
  endfunction

  // walk over the reached positions in region order
  typedef struct packed {
    set_t starts;
    exc_e exc;
  } walk_t;

  function automatic walk_t walk(set_t reached, set_t error, logic [LIMIT_W-1:0] limit);
    logic [COUNT_W-1:0] n;
    logic               done;
    walk = '0;
    walk.exc = EXC_NONE;
    n = '0;
    done = 1'b0;
    for (int p = 0; p < REGION_BYTES; p++) begin
      if (!done && reached[p]) begin
        walk.starts[p] = 1'b1;
        if (n >= COUNT_W'(limit)) begin
          walk.exc = EXC_TLV_LIMIT;
          done = 1'b1;
        end else if (error[p]) begin
          walk.exc = EXC_TLV_LENGTH;
          done = 1'b1;
        end else begin
          n = n + 1'b1;
        end
      end
    end
  endfunction

  // the record of the n-th TLV of the walk goes to output slot n
  function automatic record_t [TLV_RECORDS-1:0] slots(set_t reached, set_t error,
                                                     record_t [REGION_BYTES-1:0] records,
                                                     logic [LIMIT_W-1:0] limit);
    logic [REGION_BYTES-1:0][COUNT_W-1:0] preceding;
    set_t                                 visited;
    logic [COUNT_W-1:0]                   n;
    logic                                 done;
    n = '0;
    done = 1'b0;
    for (int p = 0; p < REGION_BYTES; p++) begin
      preceding[p] = n;
      visited[p] = !done && reached[p];
      if (visited[p]) begin
        if (n >= COUNT_W'(limit) || error[p]) done = 1'b1;
        else n = n + 1'b1;
      end
    end
    slots = '0;
    for (int r = 0; r < TLV_RECORDS; r++) begin
      for (int p = 0; p < REGION_BYTES; p++) begin
        if (visited[p] && preceding[p] == COUNT_W'(r) && COUNT_W'(r) < COUNT_W'(limit) &&
            records[p].valid) begin
          slots[r] = records[p];
        end
      end
    end
  endfunction

  // a set and every position one entry of the table leads to from it
  function automatic set_t image(set_t from, table_t jump);
    image = from;
    for (int p = 0; p < REGION_BYTES; p++) begin
      if (from[p] && jump[p] < TERMINAL) image[jump[p]] = 1'b1;
    end
  endfunction

  // one step of the walk of the interface specification
  typedef struct packed {
    logic [PTR_W-1:0] next;
    logic             error;
    record_t          record;
  } position_t;

  // bytes past the region are read as they are, because a field is only used
  // when the header fits inside the region
  function automatic logic [7:0] region_byte(logic [REGION_BYTES-1:0][7:0] bytes, int index);
    if (index >= REGION_BYTES) return 8'h00;
    return bytes[index];
  endfunction

  function automatic position_t position(logic [REGION_BYTES-1:0][7:0] bytes,
                                         logic [PTR_W-1:0] region_end, tlv_prof_t profile,
                                         logic [7:0] offset, logic [DEPTH_W-1:0] depth, int p);
    logic [7:0]          lead;
    logic [7:0]          field;
    logic                pad;
    logic                list_end;
    int                  header;
    logic [LENGTH_W-1:0] length;
    int                  least;
    logic [7:0]          kind;
    logic                hit;
    tlv_type_t           entry;
    logic [LENGTH_W-1:0] source_end;

    position = '0;
    position.next = TERMINAL;
    if (p >= int'(region_end)) return position;

    lead = region_byte(bytes, p);
    pad = profile.pad1_enable && lead == profile.pad1_type;
    list_end = !pad && profile.end_enable && lead == profile.end_type;
    header = int'(profile.type_off > profile.len_off ? profile.type_off : profile.len_off) + 1;
    least = profile.min_tlv == 3'd0 ? 1 : int'(profile.min_tlv);
    field = region_byte(bytes, p + int'(profile.len_off)) & profile.len_mask;
    length = LENGTH_W'(PRODUCT_W'(field) * PRODUCT_W'(profile.len_mult) + PRODUCT_W'(profile.len_add));
    kind = region_byte(bytes, p + int'(profile.type_off)) & profile.type_mask;

    hit = 1'b0;
    entry = '0;
    for (int t = TLV_TYPES - 1; t >= 0; t--) begin
      if (profile.types[t].enable && profile.types[t].tlv_type == kind) begin
        hit = 1'b1;
        entry = profile.types[t];
      end
    end
    source_end = LENGTH_W'(entry.src_off) + LENGTH_W'(entry.len_m1) + 1'b1;

    if (pad) begin
      if (p + 1 < int'(region_end)) position.next = PTR_W'(p + 1);
    end else if (!list_end) begin
      if (p + header > int'(region_end) || length < LENGTH_W'(least) ||
          LENGTH_W'(p) + length > LENGTH_W'(region_end) || (hit && source_end > length)) begin
        position.error = 1'b1;
      end else begin
        if (LENGTH_W'(p) + length < LENGTH_W'(region_end)) position.next = PTR_W'(LENGTH_W'(p) + length);
        if (hit) begin
          position.record.valid  = 1'b1;
          position.record.frame  = entry.frame;
          position.record.depth  = depth;
          position.record.md_off = entry.md_off;
          position.record.len_m1 = entry.len_m1;
          position.record.source = SOURCE_W'(offset) + SOURCE_W'(p) + SOURCE_W'(entry.src_off);
        end
      end
    end
  endfunction

  // cycle 1 values the later steps rely on
  function automatic logic fetched(tlv_prof_t profile, logic [2:0] header_bytes,
                                   logic [2:0] min_length,
                                   logic [TLV_TYPES-1:0][SOURCE_END_W-1:0] source_end,
                                   logic [PTR_W-1:0] region_end);
    fetched = (header_bytes == 3'(profile.type_off > profile.len_off ? profile.type_off :
                                  profile.len_off) + 3'd1) &&
        (min_length == (profile.min_tlv == 3'd0 ? 3'd1 : profile.min_tlv)) &&
        (region_end <= TERMINAL);
    for (int t = 0; t < TLV_TYPES; t++) begin
      if (int'(source_end[t]) != int'(profile.types[t].src_off) + int'(profile.types[t].len_m1) + 1) begin
        fetched = 1'b0;
      end
    end
  endfunction

  function automatic logic limit_held(logic [LIMIT_W-1:0] limit);
    return limit >= LIMIT_W'(1) && limit <= LIMIT_W'(TLV_RECORDS);
  endfunction

  // a failing TLV makes no record
  function automatic logic records_held(set_t error, record_t [REGION_BYTES-1:0] records);
    records_held = 1'b1;
    for (int p = 0; p < REGION_BYTES; p++) begin
      if (error[p] && records[p].valid) records_held = 1'b0;
    end
  endfunction

  // bytes at or past the window end read as zero
  function automatic logic [7:0] window_byte(logic [WINDOW_W-1:0] bytes, int index);
    if (index >= WINDOW_BYTES) return 8'h00;
    return bytes[8*index+:8];
  endfunction

  // the region and the window byte at the probe, taken with the fetched bytes. a value taken
  // with a region is compared with the engine's own register instead of recomputed from it
  logic [7:0] offset_taken_1;
  logic [8:0] length_1;
  logic [7:0] window_byte_1;

  always_ff @(posedge clk) begin
    if (advance) begin
      offset_taken_1 <= region.offset;
      length_1       <= region.length;
      window_byte_1  <= window_byte(window, int'(region.offset) + int'(probe));
    end
  end

  // what each cycle's lemma assumes of the registers in front of it
  logic cycle_1_held;
  logic cycle_2_held;
  logic cycle_3_held;
  logic cycle_4_held;
  logic cycle_5_held;

  always_comb begin
    cycle_1_held = fetched(prof_1, header_bytes_1, min_length_1, source_end_1, region_end_1) &&
        limit_held(limit_1) && region_end_1 == PTR_W'(length_1) && offset_1 == offset_taken_1;
    if (int'(probe) < REGION_BYTES) cycle_1_held &= bytes_1[probe] == window_byte_1;
    cycle_1_held |= !valid_1;
  end

  assign cycle_2_held = !valid_2 ||
      (rising(jump_2) && limit_held(limit_2) && records_held(error_2, records_2));
  assign cycle_3_held = !valid_3 ||
      (rising(jump_3) && limit_held(limit_3) && records_held(error_3, records_3));
  assign cycle_4_held = !valid_4 ||
      (rising(jump_4) && limit_held(limit_4) && records_held(error_4, records_4));
  assign cycle_5_held = !valid_5 || (limit_held(limit_5) && records_held(error_5, records_5));

  // what each cycle's lemma asserts of the values its registers take next
  logic fetch_taken;

  always_comb begin
    fetch_taken = fetched(prof, header_bytes_c1, min_length_c1, source_end_c1, region_end_c1) &&
        region_end_c1 == PTR_W'(region.length) &&
        limit_c1 == ((prof.count_limit == 5'd0 || int'(prof.count_limit) > TLV_RECORDS) ?
                     LIMIT_W'(TLV_RECORDS) : LIMIT_W'(prof.count_limit));
    if (int'(probe) < REGION_BYTES) begin
      fetch_taken &= bytes_c1[probe] == window_byte(window, int'(region.offset) + int'(probe));
    end
  end

`ifdef RPE_LEMMA_FETCH
  // region bytes, end and resolved profile fields
  always_comb begin
    if (lemma_step) begin
      if (region.length <= 9'(REGION_BYTES)) assert (fetch_taken);
    end
  end
`endif

`ifdef RPE_LEMMA_POSITION
  // positions against one step of the serial walk, four to a run, because
  // the solver takes far longer on all sixteen at once. the pointer of a
  // failing TLV is never followed, so it only has to keep the table rising
  localparam int FIRST = `RPE_LEMMA_POSITION;

  always_comb begin
    if (lemma_step) begin
      position_t           want;
      logic [LENGTH_W-1:0] tlv_start;
      logic [LENGTH_W-1:0] tlv_end;
      assume (fetched(prof_1, header_bytes_1, min_length_1, source_end_1, region_end_1));
      for (int p = FIRST; p < FIRST + 4 && p < REGION_BYTES; p++) begin
        want = position(bytes_1, region_end_1, prof_1, offset_1, depth_1, p);
        if (!want.error) assert (jump_c2[p] == want.next);
        assert (error_c2[p] == want.error);
        assert (records_c2[p].valid == want.record.valid);
        assert (!error_c2[p] || !records_c2[p].valid);
        if (want.record.valid) assert (records_c2[p] == want.record);

        // a record reads its own TLV only, so it stays inside the region
        tlv_start = LENGTH_W'(offset_1) + LENGTH_W'(p);
        tlv_end = LENGTH_W'(offset_1) +
            LENGTH_W'(jump_c2[p] == TERMINAL ? region_end_1 : jump_c2[p]);
        if (records_c2[p].valid) begin
          assert (LENGTH_W'(records_c2[p].source) >= tlv_start);
          assert (LENGTH_W'(records_c2[p].source) + LENGTH_W'(records_c2[p].len_m1) < tlv_end);
        end
      end
      assert (rising(jump_c2));
    end
  end
`endif

`ifdef RPE_LEMMA_STEP_2
  // steps of 1 and 2 against four serial steps
  always_comb begin
    if (lemma_step) begin
      assume (rising(jump_2));
      assert (jump_c3 == power(jump_2, 4));
      assert (reached_c3 == orbit(jump_2, first_2, 4));
      assert (rising(jump_c3));
    end
  end
`endif

`ifdef RPE_LEMMA_STEP_8
  // steps of 4 and 8 against serial steps of the table taken in
  always_comb begin
    if (lemma_step) begin
      assume (rising(jump_3));
      assert (jump_c4 == power(jump_3, 4));
      assert (reached_c4 == image(image(reached_3, jump_3), power(jump_3, 2)));
      assert (rising(jump_c4));
    end
  end
`endif

`ifdef RPE_LEMMA_STEP_32
  // steps of 16 and 32 against serial steps of the table taken in
  always_comb begin
    if (lemma_step) begin
      assume (rising(jump_4));
      assert (reached_c5 == image(image(reached_4, jump_4), power(jump_4, 2)));
    end
  end
`endif

`ifdef RPE_LEMMA_COLLECT
  // starts and exception in walk order
  always_comb begin
    if (lemma_step) begin
      walk_t want;
      assume (limit_5 >= LIMIT_W'(1) && limit_5 <= LIMIT_W'(TLV_RECORDS));
      want = walk(reached_5, error_5, limit_5);
      assert (starts_c6 == want.starts);
      assert (exc_c6 == want.exc);
    end
  end
`endif

`ifdef RPE_LEMMA_RECORDS
  // records in walk order, one output slot picked freely per run
  always_comb begin
    if (lemma_step) begin
      record_t [TLV_RECORDS-1:0] want;
      assume (limit_5 >= LIMIT_W'(1) && limit_5 <= LIMIT_W'(TLV_RECORDS));
      for (int p = 0; p < REGION_BYTES; p++) begin
        if (error_5[p]) assume (!records_5[p].valid);
      end
      want = slots(reached_5, error_5, records_5, limit_5);
      if (int'(probe) < TLV_RECORDS) assert (records_c6[probe] == want[probe]);
    end
  end
`endif

`ifdef RPE_LEMMA_CARRY
  // the registers of each cycle, after one clock edge with any advance and reset, hold what the
  // next cycle's lemma assumes, given that they did before, that the region keeps to the
  // engine's contract and that the lemmas above hold
  always_comb begin
    if (lemma_step) begin
      assume (cycle_1_held);
      assume (cycle_2_held);
      assume (cycle_3_held);
      assume (cycle_4_held);
      assume (cycle_5_held);
      if (region.length <= 9'(REGION_BYTES)) assume (fetch_taken);
      if (valid_1) assume (rising(jump_c2) && records_held(error_c2, records_c2));
      if (valid_2) assume (rising(jump_c3));
      if (valid_3) assume (rising(jump_c4));
    end else begin
      assert (cycle_1_held);
      assert (cycle_2_held);
      assert (cycle_3_held);
      assert (cycle_4_held);
      assert (cycle_5_held);
    end
  end
`endif

`ifdef RPE_LEMMA_WALK
  // the table and start each reached set was made from, carried beside it
  table_t table_3;
  table_t table_4;
  table_t table_5;
  logic   first_3;
  logic   first_4;
  logic   first_5;

  always_ff @(posedge clk) begin
    if (advance) begin
      table_3 <= jump_2;
      table_4 <= table_3;
      table_5 <= table_4;
      first_3 <= first_2;
      first_4 <= first_3;
      first_5 <= first_4;
    end
  end

  // after the steps of 1 and 2 the set holds the first 4 positions of the walk and the table
  // moves 4 steps, after the steps of 4 and 8 it holds 16 and moves 16, and after the steps of
  // 16 and 32 it holds the whole walk, which has at most REGION_BYTES positions on a rising
  // table
  logic walk_3_held;
  logic walk_4_held;
  logic walk_5_held;

  assign walk_3_held = !valid_3 || (rising(table_3) && jump_3 == power(table_3, 4) &&
                                    reached_3 == orbit(table_3, first_3, 4));
  assign walk_4_held = !valid_4 || (rising(table_4) && jump_4 == power(table_4, 16) &&
                                    reached_4 == orbit(table_4, first_4, 16));
  assign walk_5_held = !valid_5 ||
      (rising(table_5) && reached_5 == orbit(table_5, first_5, REGION_BYTES));

  // the step lemmas and the carry lemma are taken as proved, and the steps are cut out
  always_comb begin
    if (lemma_step) begin
      assume (walk_3_held);
      assume (walk_4_held);
      assume (walk_5_held);
      assume (cycle_2_held);
      assume (cycle_3_held);
      assume (cycle_4_held);
      if (valid_2) begin
        assume (jump_c3 == power(jump_2, 4));
        assume (reached_c3 == orbit(jump_2, first_2, 4));
      end
      if (valid_3) begin
        assume (jump_c4 == power(jump_3, 4));
        assume (reached_c4 == image(image(reached_3, jump_3), power(jump_3, 2)));
      end
      if (valid_4) assume (reached_c5 == image(image(reached_4, jump_4), power(jump_4, 2)));
    end else begin
      assert (walk_3_held);
      assert (walk_4_held);
      assert (walk_5_held);
    end
  end
`endif

endmodule

bind rpe_tlv rpe_tlv_lemmas #(
    .REGION_BYTES(REGION_BYTES),
    .PTR_W       (PTR_W),
    .LIMIT_W     (LIMIT_W),
    .SOURCE_END_W(SOURCE_END_W)
) u_lemmas (
    .*
);
