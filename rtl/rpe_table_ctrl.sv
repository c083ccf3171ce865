module rpe_table_ctrl
  import rpe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register side
    input  logic                                 cmd_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    // bits 23:20 and 15:8 of the command are ignored
    input  logic       [             31:0]       cmd_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 data_write,
    input  logic       [              3:0]       data_select,
    input  logic       [             31:0]       data_value,
    input  logic                                 active,
    input  logic                                 busy,
    input  logic                                 read_share,
    input  logic       [          STAGE_W-1:0]   share_stage,
    input  logic       [      ENTRY_IDX_W-1:0]   share_index,
    output logic                                 cmd_store,
    output logic                                 cmd_done,
    output logic                                 cmd_error,
    output logic                                 cmd_busy,
    output logic       [STAGING_WORDS-1:0][31:0] staging,
    output entry_tag_t                           tag,

    rpe_tbl_if.cfg  tbl,
    rpe_prof_if.cfg prof
);

  localparam int MATCH_W = $bits(match_entry_t);
  localparam int ROOT_W = $bits(root_entry_t);
  localparam int FLAG_W = $bits(flag_prof_t);
  localparam int TLV_W = $bits(tlv_prof_t);
  localparam int HASH_PROF_BITS = $bits(hash_prof_t);
  localparam int LOOKUP_W = (MATCH_W > ROOT_W) ? MATCH_W : ROOT_W;
  localparam int PROFILE_W = (FLAG_W > TLV_W) ? FLAG_W : TLV_W;
  localparam int SHORT_W = (PROFILE_W > HASH_PROF_BITS) ? PROFILE_W : HASH_PROF_BITS;
  localparam int IMAGE_W = (LOOKUP_W > SHORT_W) ? LOOKUP_W : SHORT_W;

  if (IMAGE_W > STAGING_W) begin : g_width_check
    $error("rpe_table_ctrl: entry image wider than the staging registers");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // staging bits above the widest image are never stored
  logic [STAGING_W-1:0] staging_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign staging_flat = staging;

  // command fields
  logic [3:0] field_code;
  logic [3:0] field_table;
  logic [3:0] field_stage;
  logic [7:0] field_index;
  logic       code_ok;
  logic       table_ok;
  logic       index_ok;
  logic       accept;

  assign field_code = cmd_word[31:28];
  assign field_table = cmd_word[27:24];
  assign field_stage = cmd_word[19:16];
  assign field_index = cmd_word[7:0];

  assign code_ok = (field_code >= CMD_READ) && (field_code <= CMD_CLEAR_IDLE);

  always_comb begin
    table_ok = 1'b1;
    index_ok = 1'b0;
    unique case (field_table)
      TBL_MATCH: index_ok = (field_index < 8'(ENTRIES)) && (field_stage < 4'(STAGES));
      TBL_ROOT:  index_ok = (field_index < 8'(ROOTS));
      TBL_FLAG:  index_ok = (field_index < 8'(FLAG_PROFILES));
      TBL_TLV:   index_ok = (field_index < 8'(TLV_PROFILES));
      TBL_HASH:  index_ok = (field_index < 8'(HASH_PROFILES));
      default:   table_ok = 1'b0;
    endcase
  end

  // hash profile limits, judged on the staging flops alone
  function automatic logic hash_breaks_limit(hash_field_t [HASH_FIELDS-1:0] field);
    logic [6:0] total;
    logic       bad;
    logic [5:0] field_end;
    total = '0;
    bad   = 1'b0;
    for (int f = 0; f < HASH_FIELDS; f++) begin
      field_end = 6'(field[f].offset) + 6'(field[f].len_m1);
      if (field[f].enable) begin
        total = total + 7'(field[f].len_m1) + 7'd1;
        bad   = bad || (field[f].area > AREA_CURRENT) ||
            (field_end >= 6'(MD_AREA_BYTES));
      end
    end
    return bad || (total > 7'(HASH_INPUT_BYTES));
  endfunction

  hash_field_t [HASH_FIELDS-1:0] staged_fields;
  logic                          hash_limit_bad;
  logic                          limit_refused;
  logic                          write_code;

  assign write_code     = (field_code == CMD_WRITE) || (field_code == CMD_WRITE_BAD);

  // the fields are the low bits of the image, below the key
  assign staged_fields  = staging_flat[HASH_FIELDS*$bits(hash_field_t)-1:0];
  assign hash_limit_bad = hash_breaks_limit(staged_fields);

  // a validator reads only bytes that the minimum length covers, and the descriptor is the low
  // part of both a match entry and a root entry
  /* verilator lint_off UNUSEDSIGNAL */
  // only the validator, the checksum kind and the minimum length are judged here
  desc_t staged_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  csum_kind_e staged_kind;
  logic       validator_short;
  logic       ipv4_unopened;
  logic       ipv6_unopened;
  logic       validator_unopened;
  logic       descriptor_bad;

  assign staged_desc     = staging_flat[DESC_W-1:0];
  assign staged_kind     = staged_desc.csum_kind;
  assign validator_short = staged_desc.min_len < validator_min_len(staged_desc.validator);

  // an ip validator needs its own checksum kind, because only that kind opens the ip layer
  // that bounds the layers inside it
  assign ipv4_unopened = (staged_desc.validator == VALID_IPV4) && (staged_kind != CSUM_IPV4);
  assign ipv6_unopened = (staged_desc.validator == VALID_IPV6) && (staged_kind != CSUM_IPV6);
  assign validator_unopened = ipv4_unopened || ipv6_unopened;
  assign descriptor_bad = validator_short || validator_unopened;

  assign limit_refused = write_code && (((field_table == TBL_HASH) && hash_limit_bad) ||
      (((field_table == TBL_MATCH) || (field_table == TBL_ROOT)) && descriptor_bad));

  // the digest owns the read port while it runs, so even a read is refused
  assign accept = code_ok && table_ok && index_ok && !limit_refused &&
      !(busy && (field_code != CMD_READ)) && !read_share;

  // stage 1 holds the command, stage 2 the entry it read
  logic                         decode_q;
  cmd_e                         code_q;
  table_e                       table_q;
  logic       [    STAGE_W-1:0] stage_q;
  logic       [TABLE_IDX_W-1:0] index_q;
  logic                         execute_q;
  logic       [    IMAGE_W-1:0] old_image_q;
  entry_tag_t                   old_tag_q;
  logic                         parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q  <= 1'b0;
      execute_q <= 1'b0;
      code_q    <= CMD_NOP;
      table_q   <= TBL_MATCH;
      stage_q   <= '0;
      index_q   <= '0;
    end else begin
      decode_q  <= cmd_fire && accept;
      execute_q <= decode_q;
      if (cmd_fire && accept) begin
        code_q  <= cmd_e'(field_code);
        table_q <= table_e'(field_table);
        stage_q <= field_stage;
        index_q <= field_index[TABLE_IDX_W-1:0];
      end
    end
  end

  assign cmd_busy = decode_q || execute_q;

  // entry read
  root_store_t [        ROOTS-1:0] roots;
  flag_store_t [FLAG_PROFILES-1:0] flags;
  tlv_store_t  [ TLV_PROFILES-1:0] tlvs;
  logic        [      IMAGE_W-1:0] read_image;
  entry_tag_t                      read_tag;
  hash_store_t [HASH_PROFILES-1:0] hashes;
  logic                            staging_parity;

  assign tbl.rd_stage = read_share ? share_stage : stage_q;
  assign tbl.rd_index = read_share ? share_index : index_q[ENTRY_IDX_W-1:0];

  always_comb begin
    unique case (table_q)
      TBL_ROOT: begin
        read_image     = IMAGE_W'(roots[index_q[ROOT_IDX_W-1:0]].entry);
        read_tag       = roots[index_q[ROOT_IDX_W-1:0]].tag;
        staging_parity = ^staging_flat[ROOT_W-1:0];
      end
      TBL_FLAG: begin
        read_image     = IMAGE_W'(flags[index_q[FLAG_PROF_W-1:0]].entry);
        read_tag       = flags[index_q[FLAG_PROF_W-1:0]].tag;
        staging_parity = ^staging_flat[FLAG_W-1:0];
      end
      TBL_TLV: begin
        read_image     = IMAGE_W'(tlvs[index_q[TLV_PROF_W-1:0]].entry);
        read_tag       = tlvs[index_q[TLV_PROF_W-1:0]].tag;
        staging_parity = ^staging_flat[TLV_W-1:0];
      end
      TBL_HASH: begin
        read_image     = IMAGE_W'(hashes[index_q[HASH_PROF_W-1:0]].entry);
        read_tag       = hashes[index_q[HASH_PROF_W-1:0]].tag;
        staging_parity = ^staging_flat[HASH_PROF_BITS-1:0];
      end
      default: begin
        read_image     = IMAGE_W'(tbl.rd_store.entry);
        read_tag       = tbl.rd_store.tag;
        staging_parity = ^staging_flat[MATCH_W-1:0];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (decode_q) begin
      old_image_q <= read_image;
      old_tag_q   <= read_tag;
      parity_q    <= staging_parity;
    end
  end

  // new entry
  logic                     is_read;
  logic                     is_write;
  logic                     is_member;
  logic                     refused;
  logic                     store;
  logic                     idle;
  logic       [IMAGE_W-1:0] new_image;
  entry_tag_t               new_tag;

  assign is_read   = (code_q == CMD_READ);
  assign is_write  = (code_q == CMD_WRITE) || (code_q == CMD_WRITE_BAD);
  assign is_member = old_tag_q.member[active] || old_tag_q.member_check[active];
  assign refused   = is_write && is_member;
  assign store     = execute_q && !is_read && !refused;
  assign idle      = !active;

  always_comb begin
    new_image = old_image_q;
    new_tag   = old_tag_q;
    unique case (code_q)
      CMD_WRITE, CMD_WRITE_BAD: begin
        new_image      = staging_flat[IMAGE_W-1:0];
        new_tag.parity = parity_q ^ (code_q == CMD_WRITE_BAD);
      end
      CMD_SET_IDLE, CMD_CLEAR_IDLE: begin
        new_tag.member[idle]       = (code_q == CMD_SET_IDLE);
        new_tag.member_check[idle] = (code_q == CMD_SET_IDLE);
      end
      default: ;
    endcase
  end

  assign cmd_store          = store;
  assign cmd_done           = (cmd_fire && !accept) || execute_q;
  assign cmd_error          = (cmd_fire && !accept) || (execute_q && refused);

  // match tables live in the bank
  assign tbl.wr_en          = store && (table_q == TBL_MATCH);
  assign tbl.wr_stage       = stage_q;
  assign tbl.wr_index       = index_q[ENTRY_IDX_W-1:0];
  assign tbl.wr_store.tag   = new_tag;
  assign tbl.wr_store.entry = new_image[MATCH_W-1:0];

  // roots and profiles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roots <= '0;
      flags <= '0;
      tlvs  <= '0;
    end else if (store) begin
      unique case (table_q)
        TBL_ROOT: begin
          roots[index_q[ROOT_IDX_W-1:0]].entry <= new_image[ROOT_W-1:0];
          roots[index_q[ROOT_IDX_W-1:0]].tag   <= new_tag;
        end
        TBL_FLAG: begin
          flags[index_q[FLAG_PROF_W-1:0]].entry <= new_image[FLAG_W-1:0];
          flags[index_q[FLAG_PROF_W-1:0]].tag   <= new_tag;
        end
        TBL_TLV: begin
          tlvs[index_q[TLV_PROF_W-1:0]].entry <= new_image[TLV_W-1:0];
          tlvs[index_q[TLV_PROF_W-1:0]].tag   <= new_tag;
        end
        default: ;
      endcase
    end
  end

  // hash profiles, with the good bits registered from the same next value
  hash_store_t [HASH_PROFILES-1:0] hash_next;

  always_comb begin
    hash_next = hashes;
    if (store && (table_q == TBL_HASH)) begin
      hash_next[index_q[HASH_PROF_W-1:0]].entry = new_image[HASH_PROF_BITS-1:0];
      hash_next[index_q[HASH_PROF_W-1:0]].tag   = new_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hashes <= '0;
    end else begin
      hashes <= hash_next;
    end
  end

  rpe_hash_check u_hash_check (
      .clk  (clk),
      .rst_n(rst_n),
      .next (hash_next),
      .good (prof.hash_good)
  );

  assign prof.root = roots;
  assign prof.flag = flags;
  assign prof.tlv  = tlvs;
  assign prof.hash = hashes;

  // staging registers and tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= '0;
      tag     <= '0;
    end else if (execute_q && is_read) begin
      staging <= STAGING_W'(old_image_q);
      tag     <= old_tag_q;
    end else if (data_write) begin
      staging[data_select] <= data_value;
    end
  end

endmodule
