package rpe_pkg;

  // stream, two segments per beat for 400GbE and four for 800GbE
`ifdef RPE_CONFIG_800G
  localparam int SEGMENTS = 4;
`else
  localparam int SEGMENTS = 2;
`endif
  localparam int SEG_BYTES = 128;
  localparam int BEAT_BYTES = SEGMENTS * SEG_BYTES;
  localparam int BEAT_W = BEAT_BYTES * 8;
  localparam int PORT_W = 4;
  localparam int PORTS = 1 << PORT_W;
  localparam int SEG_COUNT_W = 8;

  // one head lane per start segment and one second-pass lane per pair of segments, whose match
  // ports follow the head lanes' in every rpe_xmatch
  localparam int LANES = SEGMENTS;
  localparam int PASS_LANES = SEGMENTS / 2;
  localparam int MATCH_LANES = LANES + PASS_LANES;

  // build configuration
  // the window stays two segments wide in every configuration, because capture builds it from
  // one start beat or from the last segment and the next beat's segment 0
`ifdef RPE_CONFIG_SMALL
  localparam int CONFIG_STAGES = 2;
  localparam int CONFIG_ENTRIES = 4;
  localparam int CONFIG_RULES = 4;
  localparam int CONFIG_TLV_REGION_BYTES = 16;
  localparam int CONFIG_TLV_RECORDS = 16;
  localparam int CONFIG_SKID_DEPTH = 64;
`else
  localparam int CONFIG_STAGES = 12;
  localparam int CONFIG_ENTRIES = 32;
  localparam int CONFIG_RULES = 4;
  localparam int CONFIG_TLV_REGION_BYTES = 64;
  localparam int CONFIG_TLV_RECORDS = 16;
  localparam int CONFIG_SKID_DEPTH = 64;
`endif
  localparam int CONFIG_WINDOW_BYTES = 2 * SEG_BYTES;

  // head window
  localparam int WINDOW_BYTES = CONFIG_WINDOW_BYTES;
  localparam int WINDOW_W = WINDOW_BYTES * 8;
  localparam int WIN_LEN_W = $clog2(WINDOW_BYTES + 1);
  localparam int CURSOR_W = $clog2(WINDOW_BYTES + 1);
  localparam int VIEW_BYTES = 64;
  localparam int VIEW_W = VIEW_BYTES * 8;

  // walk
  localparam int STAGES = CONFIG_STAGES;
  localparam int STAGE_W = 4;
  localparam int ENTRIES = CONFIG_ENTRIES;
  localparam int ENTRY_IDX_W = $clog2(ENTRIES);
  localparam int NODE_W = 6;
  localparam int NODES = 1 << NODE_W;
  localparam int KEY_W = 32;
  localparam int RULES = CONFIG_RULES;
  localparam int COUNTERS = 4;
  localparam int COUNTER_W = 8;
  localparam int CONDITIONS = 2;
  localparam int HDR_COUNT_W = 4;
  localparam int DEPTH_W = 2;
  localparam int MAX_DEPTH = 2;
  localparam int EPOCHS = 2;

  // profiles and roots
  localparam int ROOTS = 8;
  localparam int ROOT_IDX_W = 3;
  localparam int FLAG_PROFILES = 8;
  localparam int FLAG_PROF_W = 3;
  localparam int FLAGS = 8;
  localparam int TLV_PROFILES = 4;
  localparam int TLV_PROF_W = 2;
  localparam int TLV_TYPES = 16;
  localparam int TLV_REGION_BYTES = CONFIG_TLV_REGION_BYTES;
  localparam int TLV_RECORDS = CONFIG_TLV_RECORDS;
  localparam int TLV_ENGINES = 2;
  localparam int HASH_PROFILES = 8;
  localparam int HASH_PROF_W = 3;
  localparam int HASH_FIELDS = 4;
  localparam int HASH_FIELD_BYTES = 16;
  localparam int HASH_KEY_BYTES = 40;
  localparam int HASH_INPUT_BYTES = 36;
  localparam int HASH_W = 32;

  // widest index of any table
  localparam int TABLE_IDX_W = (ENTRY_IDX_W > ROOT_IDX_W) ? ENTRY_IDX_W : ROOT_IDX_W;

  // metadata
  localparam int MD_BYTES = 128;
  localparam int MD_W = MD_BYTES * 8;
  localparam int MD_AREA_BYTES = 32;
  localparam int MD_FRAMES = 3;
  localparam int MD_OFF_W = 5;
  localparam int MD_LEN_W = 4;
  localparam int MD_IMM_W = 16;

  // latency in unstalled cycles
  localparam int LAT_HEAD = 2;
  localparam int LAT_STAGE = 3;
  localparam int LAT_WALK = STAGES * LAT_STAGE;
  localparam int LAT_TLV = 8;
  localparam int LAT_TLV_ENGINE = 6;
  localparam int LAT_TLV_EXTRACT = LAT_TLV - LAT_TLV_ENGINE;
  localparam int LAT_ASSEMBLE = 3;
  localparam int LAT_HASH = 1;
  localparam int LAT_LANE = LAT_WALK + LAT_TLV + LAT_ASSEMBLE + LAT_HASH;
  localparam int LAT_EGRESS = 2;
  localparam int LATENCY = LAT_HEAD + LAT_LANE + LAT_EGRESS;

  // ingress
  localparam int DEFAULT_SKID_DEPTH = CONFIG_SKID_DEPTH;
  localparam int DEFAULT_HOLD_WAIT = 16;

  // second pass: bytes 256 to 511 of every packet that extends past the head window are kept in
  // a deep capture entry, and a walk handed over at the head window's end runs again over a
  // second window of 256 bytes from the resuming node's cursor
  localparam int DEEP_BYTES = WINDOW_BYTES;
  localparam int DEEP_W = DEEP_BYTES * 8;
  // entries of each deep capture, one per pair of segments, for the packets live between
  // admission and handover: a pair allocates at most one entry per cycle with four segments per
  // beat, and two in three cycles with two
  localparam int DEEP_ENTRIES = (SEGMENTS == 2) ? 32 : 64;
  localparam int DEEP_IDX_W = $clog2(DEEP_ENTRIES);
  localparam int DEEP_LEN_W = $clog2(DEEP_BYTES + 1);
  // packet offsets inside the head window and the deep bytes, 0 to 512
  localparam int PKT_CURSOR_W = CURSOR_W + 1;

  // unstalled cycles from window close until every deep byte of a packet can be read
  // the fifo holds the newest beat of an open packet until the next beat is written or the hold
  // wait closes the packet, so the second beat after a segment 1 start leaves at most
  // 2 * HOLD_WAIT cycles after window close, and a read one cycle later sees it
  localparam int DEEP_MARGIN = 1;

  function automatic int deep_bound(int hold_wait);
    return 2 * hold_wait + DEEP_MARGIN;
  endfunction

  // handed-over slots wait until the deep bytes are in, then the window shift takes two cycles
  localparam int LAT_SHIFT = 2;

  function automatic int pass_wait(int hold_wait);
    int wait_cycles;
    wait_cycles = deep_bound(hold_wait) - (LAT_HEAD + LAT_WALK);
    return (wait_cycles > 0) ? wait_cycles : 0;
  endfunction

  // latency with the second pass on, for every packet whether it resumes or not
  function automatic int pass_latency(int hold_wait);
    return LAT_HEAD + LAT_WALK + pass_wait(hold_wait) + LAT_SHIFT + LAT_LANE + LAT_EGRESS;
  endfunction

  localparam int LATENCY2 = pass_latency(DEFAULT_HOLD_WAIT);

  // exception codes, listed in the order a node checks them
  typedef enum logic [4:0] {
    EXC_NONE          = 5'd0,
    EXC_NO_ROOT       = 5'd1,
    EXC_PARITY        = 5'd2,
    EXC_CONFIG        = 5'd3,
    EXC_LENGTH        = 5'd4,
    EXC_TRUNCATED     = 5'd5,
    EXC_CONDITION     = 5'd6,
    EXC_COUNTER_LIMIT = 5'd7,
    EXC_ENCAP_LIMIT   = 5'd8,
    EXC_NO_TRANSITION = 5'd9,
    EXC_HEADER_LIMIT  = 5'd10,
    EXC_TLV_LENGTH    = 5'd11,
    EXC_TLV_LIMIT     = 5'd12,
    EXC_VALIDATION    = 5'd13
  } exc_e;

  // the last code, and the size of the per-code counter block
  localparam exc_e EXC_LAST = EXC_VALIDATION;

  typedef enum logic [1:0] {
    COUNT_NONE      = 2'd0,
    COUNT_INCREMENT = 2'd1,
    COUNT_CLEAR     = 2'd2,
    COUNT_DECREMENT = 2'd3
  } count_op_e;

  typedef enum logic [2:0] {
    SRC_HEADER  = 3'd0,
    SRC_FLAG    = 3'd1,
    SRC_OFFSET  = 3'd2,
    SRC_LENGTH  = 3'd3,
    SRC_NODE    = 3'd4,
    SRC_COUNTER = 3'd5,
    SRC_CONST   = 3'd6,
    SRC_NONE    = 3'd7
  } src_e;

  // checksum validation
  typedef enum logic [3:0] {
    CSUM_NONE         = 4'd0,
    CSUM_IPV4         = 4'd1,
    CSUM_IPV6         = 4'd2,
    CSUM_IPV6_FRAG    = 4'd3,
    CSUM_IPV6_ROUTING = 4'd4,
    CSUM_TCP          = 4'd5,
    CSUM_UDP          = 4'd6,
    CSUM_ICMPV4       = 4'd7,
    CSUM_ICMPV6       = 4'd8
  } csum_kind_e;

  typedef enum logic [1:0] {
    IP4_NONE = 2'd0,
    IP4_GOOD = 2'd1,
    IP4_BAD  = 2'd2
  } ip4_result_e;

  typedef enum logic [1:0] {
    L4_NONE       = 2'd0,
    L4_GOOD       = 2'd1,
    L4_BAD        = 2'd2,
    L4_UNVERIFIED = 2'd3
  } l4_result_e;

  // per-layer validators
  typedef enum logic [2:0] {
    VALID_NONE   = 3'd0,
    VALID_IPV4   = 3'd1,
    VALID_IPV6   = 3'd2,
    VALID_TCP    = 3'd3,
    VALID_UDP    = 3'd4,
    VALID_GRE    = 3'd5,
    VALID_VXLAN  = 3'd6,
    VALID_GENEVE = 3'd7
  } validator_e;

  localparam int RULE_W = 4;

  // failing rule of each validator, the first in this order
  localparam logic [RULE_W-1:0] RULE_NONE = 4'd0;
  localparam logic [RULE_W-1:0] RULE_IPV4_VERSION = 4'd1;
  localparam logic [RULE_W-1:0] RULE_IPV4_IHL = 4'd2;
  localparam logic [RULE_W-1:0] RULE_IPV4_TOTAL_LENGTH = 4'd3;
  localparam logic [RULE_W-1:0] RULE_IPV4_END = 4'd4;
  localparam logic [RULE_W-1:0] RULE_IPV6_VERSION = 4'd1;
  localparam logic [RULE_W-1:0] RULE_IPV6_SOURCE = 4'd2;
  localparam logic [RULE_W-1:0] RULE_IPV6_DESTINATION = 4'd3;
  localparam logic [RULE_W-1:0] RULE_IPV6_END = 4'd4;
  localparam logic [RULE_W-1:0] RULE_TCP_OFFSET = 4'd1;
  localparam logic [RULE_W-1:0] RULE_TCP_END = 4'd2;
  localparam logic [RULE_W-1:0] RULE_UDP_LENGTH = 4'd1;
  localparam logic [RULE_W-1:0] RULE_UDP_END = 4'd2;
  localparam logic [RULE_W-1:0] RULE_GRE_VERSION = 4'd1;
  localparam logic [RULE_W-1:0] RULE_GRE_ROUTING = 4'd2;
  localparam logic [RULE_W-1:0] RULE_VXLAN_FLAG = 4'd1;
  localparam logic [RULE_W-1:0] RULE_VXLAN_RESERVED = 4'd2;
  localparam logic [RULE_W-1:0] RULE_GENEVE_VERSION = 4'd1;

  // bytes from the cursor that each validator reads, the smallest min_len a table command accepts
  function automatic logic [7:0] validator_min_len(validator_e validator);
    unique case (validator)
      VALID_IPV4:   return 8'd4;
      VALID_IPV6:   return 8'd40;
      VALID_TCP:    return 8'd13;
      VALID_UDP:    return 8'd6;
      VALID_GRE:    return 8'd2;
      VALID_VXLAN:  return 8'd8;
      VALID_GENEVE: return 8'd1;
      default:      return 8'd0;
    endcase
  endfunction

  // outer ip length at the packet end, on the end segment sideband
  typedef enum logic [1:0] {
    IPLEN_NONE       = 2'd0,
    IPLEN_GOOD       = 2'd1,
    IPLEN_BAD        = 2'd2,
    IPLEN_UNVERIFIED = 2'd3
  } ip_length_result_e;

  localparam int IP4_CHECKS = 2;
  localparam int L4_CHECKS = 2;
  // packet offsets past the window: a cursor plus a 16-bit length
  localparam int IP_END_W = 17;
  localparam int CSUM_W = 16;
  // byte offset inside the egress running sum, below one window
  localparam int SUM_OFFSET_W = CURSOR_W - 1;

  // table access
  typedef enum logic [3:0] {
    TBL_MATCH = 4'd0,
    TBL_ROOT  = 4'd1,
    TBL_FLAG  = 4'd2,
    TBL_TLV   = 4'd3,
    TBL_HASH  = 4'd4
  } table_e;

  typedef enum logic [3:0] {
    CMD_NOP        = 4'd0,
    CMD_READ       = 4'd1,
    CMD_WRITE      = 4'd2,
    CMD_WRITE_BAD  = 4'd3,
    CMD_SET_IDLE   = 4'd4,
    CMD_CLEAR_IDLE = 4'd5
  } cmd_e;

  localparam int STAGING_WORDS = 16;
  localparam int STAGING_W = STAGING_WORDS * 32;

  // node descriptor
  typedef struct packed {
    logic        enable;
    logic        negate;
    logic [5:0]  offset;
    logic [15:0] mask;
    logic [15:0] value;
    logic [3:0]  code;
  } cond_t;

  typedef struct packed {
    logic                enable;
    logic                frame;
    logic [MD_OFF_W-1:0] md_off;
    logic [MD_LEN_W-1:0] len_m1;
    src_e                source;
    logic [MD_IMM_W-1:0] arg;
  } rule_t;

  typedef struct packed {
    validator_e             validator;
    logic                   hash_enable;
    logic [HASH_PROF_W-1:0] hash_prof;
    csum_kind_e             csum_kind;
    logic [NODE_W-1:0]      node_id;
    logic                   leaf;
    logic                   overlay;
    logic                   encap;
    logic [7:0]             min_len;
    logic                   len_enable;
    logic [5:0]             len_off;
    logic [2:0]             len_bytes;
    logic [31:0]            len_mask;
    logic                   len_swap;
    logic [3:0]             len_mult;
    logic [7:0]             len_add;
    logic                   flag_enable;
    logic [FLAG_PROF_W-1:0] flag_prof;
    logic [5:0]             next_off;
    logic [2:0]             next_bytes;
    cond_t [CONDITIONS-1:0] cond;
    count_op_e              count_op;
    logic [1:0]             count_idx;
    logic                   tlv_enable;
    logic [TLV_PROF_W-1:0]  tlv_prof;
    logic [7:0]             tlv_off;
    rule_t [RULES-1:0]      rule;
  } desc_t;

  localparam int DESC_W = $bits(desc_t);

  // table entries, contents only
  typedef struct packed {
    logic [NODE_W-1:0] node_value;
    logic [NODE_W-1:0] node_mask;
    logic [KEY_W-1:0]  key_value;
    logic [KEY_W-1:0]  key_mask;
    desc_t             action;
  } match_entry_t;

  typedef struct packed {
    logic [PORTS-1:0]                   port_set;
    logic [HDR_COUNT_W-1:0]             header_limit;
    logic [DEPTH_W-1:0]                 encap_limit;
    logic [COUNTERS-1:0][COUNTER_W-1:0] count_limit;
    desc_t                              root;
  } root_entry_t;

  typedef struct packed {
    logic        enable;
    logic [15:0] mask;
    logic [15:0] value;
    logic [4:0]  size;
  } flag_t;

  typedef struct packed {
    logic [5:0]        word_off;
    flag_t [FLAGS-1:0] flag;
  } flag_prof_t;

  typedef struct packed {
    logic                enable;
    logic [7:0]          tlv_type;
    logic                frame;
    logic [MD_OFF_W-1:0] md_off;
    logic [MD_LEN_W-1:0] len_m1;
    logic [7:0]          src_off;
  } tlv_type_t;

  typedef struct packed {
    logic                      pad1_enable;
    logic [7:0]                pad1_type;
    logic                      end_enable;
    logic [7:0]                end_type;
    logic [1:0]                type_off;
    logic [7:0]                type_mask;
    logic [1:0]                len_off;
    logic [7:0]                len_mask;
    logic [3:0]                len_mult;
    logic [7:0]                len_add;
    logic [2:0]                min_tlv;
    logic [4:0]                count_limit;
    tlv_type_t [TLV_TYPES-1:0] types;
  } tlv_prof_t;

  // steering hash profile
  typedef enum logic [2:0] {
    AREA_BASE    = 3'd0,
    AREA_FRAME0  = 3'd1,
    AREA_FRAME1  = 3'd2,
    AREA_FRAME2  = 3'd3,
    AREA_CURRENT = 3'd4
  } hash_area_e;

  typedef struct packed {
    logic                enable;
    hash_area_e          area;
    logic [MD_OFF_W-1:0] offset;
    logic [MD_LEN_W-1:0] len_m1;
  } hash_field_t;

  // key byte 0 in the top byte, so key bit j of the hash is bit HASH_KEY_BYTES*8-1-j
  typedef struct packed {
    logic [HASH_KEY_BYTES*8-1:0]   key;
    hash_field_t [HASH_FIELDS-1:0] field;
  } hash_prof_t;

  // every stored entry carries its membership twice and a parity bit
  typedef struct packed {
    logic [EPOCHS-1:0] member;
    logic [EPOCHS-1:0] member_check;
    logic              parity;
  } entry_tag_t;

  typedef struct packed {
    entry_tag_t   tag;
    match_entry_t entry;
  } match_store_t;

  typedef struct packed {
    entry_tag_t  tag;
    root_entry_t entry;
  } root_store_t;

  typedef struct packed {
    entry_tag_t tag;
    flag_prof_t entry;
  } flag_store_t;

  typedef struct packed {
    entry_tag_t tag;
    tlv_prof_t  entry;
  } tlv_store_t;

  typedef struct packed {
    entry_tag_t tag;
    hash_prof_t entry;
  } hash_store_t;

  // stream beat
  typedef struct packed {
    logic                                 valid;
    logic [BEAT_W-1:0]                    data;
    logic [SEGMENTS-1:0]                  sop;
    logic [SEGMENTS-1:0]                  eop;
    logic [SEGMENTS-1:0][SEG_COUNT_W-1:0] count;
    logic [SEGMENTS-1:0]                  mac_err;
    logic [SEGMENTS-1:0][PORT_W-1:0]      port;
    logic [SEGMENTS-1:0]                  trunc;
  } beat_t;

  // head handed to a lane
  typedef struct packed {
    logic                 valid;
    logic [WINDOW_W-1:0]  window;
    logic [WIN_LEN_W-1:0] win_len;
    logic                 whole;
    logic                 full;
    logic                 trunc;
    logic                 gap;
    logic                 mac_err;
    logic [PORT_W-1:0]    port;
    logic                 epoch;
    logic                 root_hit;
    logic                 root_parity_err;
    logic [ROOT_IDX_W-1:0] root_par_index;
    root_entry_t          root;
    logic [DEEP_IDX_W-1:0] deep_index;
  } head_t;

  // records and regions
  typedef struct packed {
    logic                valid;
    logic                frame;
    logic [DEPTH_W-1:0]  depth;
    logic [MD_OFF_W-1:0] md_off;
    logic [MD_LEN_W-1:0] len_m1;
    logic                immediate;
    logic [MD_IMM_W-1:0] source;
  } record_t;

  typedef struct packed {
    logic                  valid;
    logic [TLV_PROF_W-1:0] prof;
    logic [7:0]            offset;
    logic [8:0]            length;
    logic [NODE_W-1:0]     node_id;
    logic [CURSOR_W-1:0]   cursor;
    logic [DEPTH_W-1:0]    depth;
  } region_t;

  // outcome of one TLV engine, records in region order
  typedef struct packed {
    logic                          valid;
    exc_e                          exc;
    record_t [TLV_RECORDS-1:0]     records;
  } tlv_result_t;

  // first parity or membership-copy error met by a walk
  typedef struct packed {
    logic                   valid;
    table_e                 table_id;
    logic [STAGE_W-1:0]     stage;
    logic [TABLE_IDX_W-1:0] index;
  } par_report_t;

  // checksum state of a walk
  // cursor, start, stop and ip_cursor are offsets in the slot's window, ip_end and range_end are
  // packet offsets, and a packet offset is the slot's base plus its window offset
  // an ip layer passed before a handover lies outside the second window, so its pseudo-header
  // address sum is formed at the handover and travels as addr_sum with before_base set
  typedef struct packed {
    logic                valid;
    logic                ipv6;
    logic                fragmented;
    logic                unverifiable;
    // ipv6 payload length 0, so no validator rule uses the ip end
    logic                end_unknown;
    logic [CURSOR_W-1:0] cursor;
    logic [IP_END_W-1:0] ip_end;
    logic                before_base;
    logic [CSUM_W-1:0]   addr_sum;
  } ip_layer_t;

  // outermost ip end of a packet not held whole, compared with the packet length at egress
  typedef struct packed {
    logic                valid;
    logic [STAGE_W-1:0]  stage;
    logic [IP_END_W-1:0] ip_end;
  } outer_check_t;

  typedef struct packed {
    logic                valid;
    logic [STAGE_W-1:0]  stage;
    logic [CURSOR_W-1:0] start;
    logic [CURSOR_W-1:0] stop;
  } ip4_check_t;

  // range [start, range_end), or to the packet end when to_end is set
  typedef struct packed {
    logic                valid;
    logic [STAGE_W-1:0]  stage;
    csum_kind_e          kind;
    logic                unverified;
    logic                no_sum;
    logic                to_end;
    logic [CURSOR_W-1:0] start;
    logic [IP_END_W-1:0] range_end;
    logic                ip_valid;
    logic                ipv6;
    logic [CURSOR_W-1:0] ip_cursor;
    logic                ip_before_base;
    logic [CSUM_W-1:0]   ip_addr_sum;
  } l4_check_t;

  typedef struct packed {
    ip_layer_t                    ip;
    ip4_check_t [IP4_CHECKS-1:0]  ip4;
    l4_check_t [L4_CHECKS-1:0]    l4;
    outer_check_t                 outer;
  } csum_state_t;

  // lane part of the outer ip length check
  typedef struct packed {
    logic                pending;
    logic [IP_END_W-1:0] ip_end;
  } ip_length_part_t;

  // lane part of an L4 check, finished at the packet's end segment
  typedef struct packed {
    l4_result_e              result;
    logic                    pending;
    logic                    to_end;
    logic [CSUM_W-1:0]       sum;
    logic [IP_END_W-1:0]     range_end;
    // range start inside the running sum, 0 when the sum alone decides
    logic [SUM_OFFSET_W-1:0] nonzero_from;
  } l4_part_t;

  // hash profile named by a node that passed, with the depth of its frame records
  typedef struct packed {
    logic                   valid;
    logic [HASH_PROF_W-1:0] prof;
    logic [DEPTH_W-1:0]     depth;
  } hash_choice_t;

  // walk state carried from stage to stage
  typedef struct packed {
    logic                               valid;
    logic [WINDOW_W-1:0]                window;
    logic [WIN_LEN_W-1:0]               win_len;
    logic                               whole;
    logic                               full;
    logic                               trunc;
    logic                               gap;
    logic                               mac_err;
    logic [PORT_W-1:0]                  port;
    logic                               epoch;
    logic                               lane;
    logic [DEEP_IDX_W-1:0]              deep_index;
    logic                               resumed;
    logic [STAGE_W-1:0]                 resume_stage;
    logic [CURSOR_W-1:0]                base;
    logic                               running;
    exc_e                               exc;
    logic [3:0]                         cond_code;
    validator_e                         validator;
    logic [RULE_W-1:0]                  validation_rule;
    logic                               parity_err;
    logic [NODE_W-1:0]                  stop_node;
    logic [CURSOR_W-1:0]                stop_cursor;
    desc_t                              desc;
    logic [CURSOR_W-1:0]                cursor;
    logic [DEPTH_W-1:0]                 depth;
    logic [HDR_COUNT_W-1:0]             hdr_count;
    logic [COUNTERS-1:0][COUNTER_W-1:0] count;
    logic [HDR_COUNT_W-1:0]             header_limit;
    logic [DEPTH_W-1:0]                 encap_limit;
    logic [COUNTERS-1:0][COUNTER_W-1:0] count_limit;
    record_t [STAGES-1:0][RULES-1:0]    records;
    region_t [STAGES-1:0]               regions;
    logic [STAGES-1:0]                  node_valid;
    logic [STAGES-1:0][NODE_W-1:0]      node_trail;
    par_report_t                        par;
    csum_state_t                        csum;
    hash_choice_t [STAGES-1:0]          hash_trail;
  } slot_t;

  // status word beside every start segment
  // twelve region slots in every build keep the transmit port and the status layout fixed, and
  // slots of stages that are not built read as zero
  localparam int STATUS_REGIONS = 12;

  // offset bit 8 sits in a bit that was reserved before the second pass, so the slot layout of
  // earlier releases holds
  typedef struct packed {
    logic [1:0] reserved;
    logic       offset_hi;
    logic [8:0] length;
    logic [7:0] offset;
  } region_slot_t;

  typedef struct packed {
    logic [HASH_W-1:0]              hash;
    logic [HASH_PROF_W-1:0]         hash_prof;
    logic                           hash_valid;
    logic [16:0]                    reserved;
    logic [RULE_W-1:0]              validation_rule;
    validator_e                     validator;
    ip4_result_e [IP4_CHECKS-1:0]   ip4;
  } status_ext_t;

  typedef struct packed {
    status_ext_t                       ext;
    region_slot_t [STATUS_REGIONS-1:0] region;
    logic [3:0]                reserved_hi;
    logic [STATUS_REGIONS-1:0] region_valid;
    logic [2:0]                reserved;
    logic                      stop_cursor_hi;
    logic [CURSOR_W-1:0]       resume_cursor;
    logic [STAGE_W-1:0]        resume_stage;
    logic                      resumed;
    logic [WIN_LEN_W-1:0]      win_len;
    logic [CURSOR_W-1:0]       stop_cursor;
    logic                      tlv_unparsed;
    logic                      parity_err;
    logic                      full;
    logic                      gap;
    logic                      mac_err;
    logic                      trunc;
    logic [3:0]                cond_code;
    logic                      epoch;
    logic [DEPTH_W-1:0]        depth;
    logic [HDR_COUNT_W-1:0]    hdr_count;
    logic [NODE_W-1:0]         stop_node;
    exc_e                      exc;
  } status_t;

  localparam int STATUS_W = $bits(status_t);

  typedef struct packed {
    logic                        valid;
    logic [MD_W-1:0]             md;
    status_t                     status;
    l4_part_t [L4_CHECKS-1:0]    l4;
    ip_length_part_t             ip_length;
  } lane_out_t;

  // finished walk, for statistics and parity capture
  typedef struct packed {
    logic                          valid;
    status_t                       status;
    logic [STAGES-1:0]             node_valid;
    logic [STAGES-1:0][NODE_W-1:0] node_trail;
    par_report_t                   par;
  } walk_report_t;

  // walk trail carried past the stages
  typedef struct packed {
    logic [STAGES-1:0]             node_valid;
    logic [STAGES-1:0][NODE_W-1:0] node_trail;
    par_report_t                   par;
  } trail_t;

  // checksum layer and check valid bits cleared, other fields kept
  function automatic csum_state_t csum_empty(input csum_state_t state);
    csum_state_t result;
    result = state;
    result.ip.valid = 1'b0;
    for (int i = 0; i < IP4_CHECKS; i++) begin
      result.ip4[i].valid = 1'b0;
    end
    for (int i = 0; i < L4_CHECKS; i++) begin
      result.l4[i].valid = 1'b0;
    end
    result.outer.valid = 1'b0;
    return result;
  endfunction

  // slot without a packet: the slot, record, region, node and parity report valid bits are
  // cleared and the data is kept
  function automatic slot_t slot_empty(slot_t slot);
    slot_t result;
    result         = slot;
    result.valid   = 1'b0;
    result.running = 1'b0;
    for (int k = 0; k < STAGES; k++) begin
      for (int r = 0; r < RULES; r++) begin
        result.records[k][r].valid = 1'b0;
      end
      result.regions[k].valid = 1'b0;
    end
    result.node_valid = '0;
    for (int k = 0; k < STAGES; k++) begin
      result.hash_trail[k].valid = 1'b0;
    end
    result.par.valid  = 1'b0;
    result.csum       = csum_empty(slot.csum);
    return result;
  endfunction

  // match lookup, one per stage and lane
  typedef struct packed {
    logic                   valid;
    logic                   epoch;
    logic [NODE_W-1:0]      node;
    logic [KEY_W-1:0]       key;
    logic [ENTRY_IDX_W-1:0] act_index;
  } match_req_t;

  typedef struct packed {
    logic                   hit;
    logic [ENTRY_IDX_W-1:0] index;
    logic                   parity_err;
    logic [ENTRY_IDX_W-1:0] parity_index;
    desc_t                  action;
    logic                   action_parity_err;
  } match_rsp_t;

  // register map, byte addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAMS = 12'h004;
  localparam logic [11:0] REG_VERSION = 12'h008;
  localparam logic [11:0] REG_CAPS = 12'h00c;
  localparam logic [11:0] REG_EPOCH = 12'h010;
  localparam logic [11:0] REG_COMMIT = 12'h014;
  localparam logic [11:0] REG_PASS_CTRL = 12'h018;
  localparam logic [11:0] REG_PASS_STATUS = 12'h01c;
  localparam logic [11:0] REG_TBL_CMD = 12'h020;
  localparam logic [11:0] REG_TBL_TAG = 12'h024;
  localparam logic [11:0] REG_TBL_DATA = 12'h040;
  localparam logic [11:0] REG_PAR_STATUS = 12'h080;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h084;
  localparam logic [11:0] REG_PAR_COUNT = 12'h088;
  localparam logic [11:0] REG_RX_DROPPED = 12'h0a0;
  localparam logic [11:0] REG_RX_TRUNCATED = 12'h0a4;
  localparam logic [11:0] REG_RX_STRAY = 12'h0a8;
  localparam logic [11:0] REG_DIGEST_CTRL = 12'h0c0;
  localparam logic [11:0] REG_DIGEST_STATUS = 12'h0c4;
  localparam logic [11:0] REG_DIGEST0 = 12'h0e0;
  localparam logic [11:0] REG_STATS_CTRL = 12'h400;
  localparam logic [11:0] REG_STATS_PKT_IN = 12'h480;
  localparam logic [11:0] REG_STATS_PKT_OUT = 12'h488;
  localparam logic [11:0] REG_STATS_IP4_BAD = 12'h490;
  localparam logic [11:0] REG_STATS_L4_BAD = 12'h498;
  localparam logic [11:0] REG_STATS_L4_UNVERIFIED = 12'h4a0;
  localparam logic [11:0] REG_STATS_RESUMED = 12'h4a8;
  localparam logic [11:0] REG_STATS_IP_LENGTH_BAD = 12'h4b0;
  localparam logic [11:0] REG_STATS_EXC = 12'h500;
  localparam logic [11:0] REG_STATS_NODE = 12'h600;

  // register blocks behind the configuration port, by word address
  localparam int REG_WORD_W = 10;
  localparam logic [11:0] REG_DIGEST_BASE = 12'h0c0;
  localparam logic [11:0] REG_DIGEST_LIMIT = 12'h100;
  localparam logic [11:0] REG_STATS_BASE = 12'h400;
  localparam logic [11:0] REG_STATS_LIMIT = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h5250_4531;

  // release 1.5, major in bits 31:16 and minor in bits 15:0
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0005;

  // segments per beat, head lanes and second-pass lanes of this build
  localparam int CAPS_SEGMENTS_SHIFT = 0;
  localparam int CAPS_LANES_SHIFT = 8;
  localparam int CAPS_PASS_LANES_SHIFT = 12;
  localparam logic [31:0] CAPS_VALUE = (32'(SEGMENTS) << CAPS_SEGMENTS_SHIFT) |
      (32'(LANES) << CAPS_LANES_SHIFT) | (32'(PASS_LANES) << CAPS_PASS_LANES_SHIFT);

  function automatic logic [31:0] params_value(logic [7:0] skid_depth);
    return {8'(LATENCY), 8'(ENTRIES), 4'(STAGES), 4'(ROOTS), skid_depth};
  endfunction

endpackage
