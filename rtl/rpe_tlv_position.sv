module rpe_tlv_position
  import rpe_pkg::*;
#(
    parameter int REGION_BYTES = TLV_REGION_BYTES,
    parameter int POSITION = 0,
    parameter int PTR_W = $clog2(REGION_BYTES + 1),
    parameter int SOURCE_END_W = 9
) (
    input  logic      [          3:0][             7:0] head,
    input  logic      [    PTR_W-1:0]                   region_end,
    /* verilator lint_off UNUSEDSIGNAL */
    // minimum and limit arrive resolved
    input  tlv_prof_t                                   prof,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [          2:0]                   header_bytes,
    input  logic      [          2:0]                   min_length,
    input  logic      [TLV_TYPES-1:0][SOURCE_END_W-1:0] source_end,
    input  logic      [          7:0]                   region_offset,
    input  logic      [  DEPTH_W-1:0]                   depth,
    output logic      [    PTR_W-1:0]                   next,
    output logic                                        failed,
    output record_t                                     record
);

  localparam int LENGTH_W = 12;
  localparam int SOURCE_W = 10;
  localparam int TYPE_IDX_W = $clog2(TLV_TYPES);
  localparam logic [PTR_W-1:0] HERE = PTR_W'(POSITION);
  localparam logic [PTR_W-1:0] TERMINAL = PTR_W'(REGION_BYTES);

  logic                         in_region;
  logic      [    LENGTH_W-1:0] space;
  logic                         pad;
  logic                         list_end;
  logic      [             7:0] field;
  logic      [    LENGTH_W-1:0] length;
  logic                         fits;
  logic                         too_short;
  logic                         too_long;
  logic                         error;
  logic      [             7:0] type_value;
  logic                         hit;
  logic      [  TYPE_IDX_W-1:0] type_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // enable and type are used by the match only
  tlv_type_t                    entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    SOURCE_W-1:0] source;
  logic      [   TLV_TYPES-1:0] type_hit;
  logic      [   TLV_TYPES-1:0] type_first;
  logic      [SOURCE_END_W-1:0] first_end;
  logic                         source_past;

  assign in_region = region_end > HERE;
  assign space     = LENGTH_W'(region_end - HERE);

  // pad wins over end of list when both types are equal
  assign pad       = prof.pad1_enable && (head[0] == prof.pad1_type);
  assign list_end  = !pad && prof.end_enable && (head[0] == prof.end_type);

  // exact length, never saturated
  assign field     = head[prof.len_off] & prof.len_mask;
  assign length    = LENGTH_W'(field) * LENGTH_W'(prof.len_mult) + LENGTH_W'(prof.len_add);

  assign fits      = LENGTH_W'(header_bytes) <= space;
  assign too_short = length < LENGTH_W'(min_length);
  assign too_long  = length > space;
  assign error     = in_region && !pad && !list_end && (!fits || too_short || too_long);

  // every pointer at or past the region end goes to the terminal, so the doubling steps never
  // leave the region
  always_comb begin
    next = TERMINAL;
    if (in_region && pad) begin
      if (space > LENGTH_W'(1)) begin
        next = HERE + PTR_W'(1);
      end
    end else if (in_region && !list_end && !error && (length < space)) begin
      next = HERE + length[PTR_W-1:0];
    end
  end

  // lowest-indexed enabled type entry
  assign type_value = head[prof.type_off] & prof.type_mask;

  always_comb begin
    hit        = 1'b0;
    type_index = '0;
    for (int t = TLV_TYPES - 1; t >= 0; t--) begin
      if (prof.types[t].enable && (prof.types[t].tlv_type == type_value)) begin
        hit        = 1'b1;
        type_index = TYPE_IDX_W'(t);
      end
    end
  end

  // the source bound repeats the match as a one-hot pick, to keep the priority chain of the
  // entry select off the length compare
  always_comb begin
    for (int t = 0; t < TLV_TYPES; t++) begin
      type_hit[t] = prof.types[t].enable && (prof.types[t].tlv_type == type_value);
    end
    for (int t = 0; t < TLV_TYPES; t++) begin
      type_first[t] = type_hit[t] && ((type_hit & TLV_TYPES'((1 << t) - 1)) == '0);
    end
    first_end = '0;
    for (int t = 0; t < TLV_TYPES; t++) begin
      first_end = first_end | (type_first[t] ? source_end[t] : '0);
    end
  end

  // a record past the end of its own tlv fails the tlv
  assign source_past = LENGTH_W'(first_end) > length;
  assign failed = error || (in_region && !pad && !list_end && source_past);

  assign entry = prof.types[type_index];
  assign source = SOURCE_W'(region_offset) + SOURCE_W'(POSITION) + SOURCE_W'(entry.src_off);

  always_comb begin
    record = '0;
    if (in_region && !pad && !list_end && !error && hit) begin
      record.valid  = !source_past;
      record.frame  = entry.frame;
      record.depth  = depth;
      record.md_off = entry.md_off;
      record.len_m1 = entry.len_m1;
      record.source = MD_IMM_W'(source);
    end
  end

endmodule
