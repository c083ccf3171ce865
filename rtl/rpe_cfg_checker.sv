module rpe_cfg_checker
  import rpe_pkg::*;
#(
    parameter int INFLIGHT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        awvalid,
    input logic        awready,
    input logic [ 9:0] aw_word,
    input logic        wvalid,
    input logic        wready,
    input logic        w_commit,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arready,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,

    input logic                                active,
    input logic                                drain_busy,
    input logic                                digest_busy,
    input logic                                cmd_busy,
    input logic [SEGMENTS-1:0]                 admit,
    input logic                                admit_epoch,
    input logic [SEGMENTS-1:0]                 depart,
    input logic [SEGMENTS-1:0]                 depart_epoch,
    input logic [  EPOCHS-1:0][INFLIGHT_W-1:0] inflight,

    input logic                             table_write,
    input logic         [      STAGE_W-1:0] table_stage,
    input logic         [  ENTRY_IDX_W-1:0] table_index,
    input match_store_t                     table_store,
    input root_store_t  [        ROOTS-1:0] root,
    input flag_store_t  [FLAG_PROFILES-1:0] flag,
    input tlv_store_t   [ TLV_PROFILES-1:0] tlv,
    input hash_store_t  [HASH_PROFILES-1:0] hash,
    input logic         [HASH_PROFILES-1:0] hash_good,

    input logic pass_write,
    input logic block_empty,
    input logic pass_enable,
    input logic pass_clear
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [9:0] WORD_COMMIT = REG_COMMIT[11:2];

  // write handshakes seen at the port
  logic       aw_held;
  logic       w_held;
  logic [9:0] aw_word_held;
  logic       w_commit_held;
  logic       aw_take;
  logic       w_take;
  logic       write_effect;
  logic [9:0] write_word;
  logic       write_commit;

  assign aw_take      = awvalid && awready;
  assign w_take       = wvalid && wready;
  assign write_effect = (aw_held || aw_take) && (w_held || w_take);
  assign write_word   = aw_held ? aw_word_held : aw_word;
  assign write_commit = w_held ? w_commit_held : w_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else if (write_effect) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held      <= 1'b1;
        aw_word_held <= aw_word;
      end
      if (w_take) begin
        w_held        <= 1'b1;
        w_commit_held <= w_commit;
      end
    end
  end

  // shadow epochs and drain
  logic                              commit_write;
  logic                              commit_taken;
  logic                              commit_write_q;
  logic                              commit_refused_q;
  logic [       2:0]                 taken_delay;
  logic                              register_epoch;
  logic                              stamp_epoch;
  logic                              drain_q;
  logic                              drain;
  logic [EPOCHS-1:0][INFLIGHT_W-1:0] count;
  logic [EPOCHS-1:0][INFLIGHT_W-1:0] admits;
  logic [EPOCHS-1:0][INFLIGHT_W-1:0] departs;

  assign commit_write = write_effect && (write_word == WORD_COMMIT) && write_commit;
  assign commit_taken = commit_write && !drain && !digest_busy;

  // busy from c+1 until the old epoch is empty, at c+4 or later
  assign drain = drain_q && !((taken_delay == '0) && (count[!register_epoch] == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_write_q   <= 1'b0;
      commit_refused_q <= 1'b0;
      taken_delay      <= '0;
      register_epoch   <= 1'b0;
      stamp_epoch      <= 1'b0;
      drain_q          <= 1'b0;
    end else begin
      commit_write_q   <= commit_write;
      commit_refused_q <= commit_write && (drain || digest_busy);
      taken_delay      <= {taken_delay[1:0], commit_taken};
      register_epoch   <= register_epoch ^ commit_taken;
      stamp_epoch      <= stamp_epoch ^ taken_delay[2];
      drain_q          <= commit_taken || drain;
    end
  end

  for (genvar e = 0; e < EPOCHS; e++) begin : g_count
    assign admits[e] = (stamp_epoch == 1'(e)) ? INFLIGHT_W'($countones(admit)) : '0;
    assign departs[e] = INFLIGHT_W'($countones(depart & ~(depart_epoch ^ {SEGMENTS{1'(e)}})));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[e] <= '0;
      end else begin
        count[e] <= count[e] + admits[e] - departs[e];
      end
    end
  end

  // shadow of the match tables
  match_store_t [STAGES-1:0][ENTRIES-1:0] match_store;
  match_store_t                           match_old;

  assign match_old = match_store[table_stage][table_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          match_store[stage][i] <= '0;
        end
      end
    end else if (table_write && (table_stage < STAGE_W'(STAGES))) begin
      match_store[table_stage][table_index] <= table_store;
    end
  end

  function automatic logic in_epoch(input logic [EPOCHS-1:0] member,
                                    input logic [EPOCHS-1:0] member_check, input logic epoch);
    return member[epoch] || member_check[epoch];
  endfunction

  // only the idle membership bits of an active-epoch entry may change, because no walk of the
  // active epoch reads them
  function automatic logic active_change(input entry_tag_t old_tag, input entry_tag_t new_tag,
                                         input logic image_changed, input logic epoch);
    return (in_epoch(old_tag.member, old_tag.member_check, epoch) ||
            in_epoch(new_tag.member, new_tag.member_check, epoch)) &&
        (image_changed || (old_tag.parity != new_tag.parity) ||
         (old_tag.member[epoch] != new_tag.member[epoch]) ||
         (old_tag.member_check[epoch] != new_tag.member_check[epoch]));
  endfunction

  // root and profile changes, seen one cycle after the store and never across a reset
  root_store_t [        ROOTS-1:0] root_q;
  flag_store_t [FLAG_PROFILES-1:0] flag_q;
  tlv_store_t  [ TLV_PROFILES-1:0] tlv_q;
  hash_store_t [HASH_PROFILES-1:0] hash_q;
  logic                            epoch_q;
  logic                            drain_was;
  logic                            compare;
  logic                            profile_bad;

  always_ff @(posedge clk) begin
    root_q    <= root;
    flag_q    <= flag;
    tlv_q     <= tlv;
    hash_q    <= hash;
    epoch_q   <= register_epoch;
    drain_was <= drain;
    compare   <= rst_n;
  end

  always_comb begin
    profile_bad = 1'b0;
    for (int i = 0; i < ROOTS; i++) begin
      if (compare && (root[i] != root_q[i])) begin
        profile_bad = profile_bad || drain_was ||
            active_change(root_q[i].tag, root[i].tag, root_q[i].entry != root[i].entry, epoch_q);
      end
    end
    for (int i = 0; i < FLAG_PROFILES; i++) begin
      if (compare && (flag[i] != flag_q[i])) begin
        profile_bad = profile_bad || drain_was ||
            active_change(flag_q[i].tag, flag[i].tag, flag_q[i].entry != flag[i].entry, epoch_q);
      end
    end
    for (int i = 0; i < TLV_PROFILES; i++) begin
      if (compare && (tlv[i] != tlv_q[i])) begin
        profile_bad = profile_bad || drain_was ||
            active_change(tlv_q[i].tag, tlv[i].tag, tlv_q[i].entry != tlv[i].entry, epoch_q);
      end
    end
    for (int i = 0; i < HASH_PROFILES; i++) begin
      if (compare && (hash[i] != hash_q[i])) begin
        profile_bad = profile_bad || drain_was ||
            active_change(hash_q[i].tag, hash[i].tag, hash_q[i].entry != hash[i].entry, epoch_q);
      end
    end
  end

  // hash profiles: the good bit of the stored entry, and no stored profile past a limit
  logic [HASH_PROFILES-1:0] hash_good_expected;
  logic [HASH_PROFILES-1:0] hash_in_limits;

  always_comb begin
    for (int i = 0; i < HASH_PROFILES; i++) begin
      int total;
      hash_good_expected[i] = (^hash[i].entry == hash[i].tag.parity) &&
          (hash[i].tag.member == hash[i].tag.member_check);
      hash_in_limits[i] = 1'b1;
      total = 0;
      for (int f = 0; f < HASH_FIELDS; f++) begin
        if (hash[i].entry.field[f].enable) begin
          total = total + int'(hash[i].entry.field[f].len_m1) + 1;
          if (int'(hash[i].entry.field[f].area) > 4 ||
              int'(hash[i].entry.field[f].offset) + int'(hash[i].entry.field[f].len_m1) + 1 > 32) begin
            hash_in_limits[i] = 1'b0;
          end
        end
      end
      if (total > 36) hash_in_limits[i] = 1'b0;
    end
  end

  // descriptors: the validator minimum, and an ip validator only with its own checksum kind
  function automatic logic descriptor_legal(input validator_e validator, input csum_kind_e kind,
                                            input logic [7:0] min_len);
    int minimum;
    unique case (validator)
      VALID_IPV4:   minimum = 4;
      VALID_IPV6:   minimum = 40;
      VALID_TCP:    minimum = 13;
      VALID_UDP:    minimum = 6;
      VALID_GRE:    minimum = 2;
      VALID_VXLAN:  minimum = 8;
      VALID_GENEVE: minimum = 1;
      default:      minimum = 0;
    endcase
    return (int'(min_len) >= minimum) && !((validator == VALID_IPV4) && (kind != CSUM_IPV4)) &&
        !((validator == VALID_IPV6) && (kind != CSUM_IPV6));
  endfunction

  logic [ROOTS-1:0] root_legal;
  logic             action_legal;

  always_comb begin
    for (int i = 0; i < ROOTS; i++) begin
      root_legal[i] = descriptor_legal(
          root[i].entry.root.validator, root[i].entry.root.csum_kind, root[i].entry.root.min_len
      );
    end
    action_legal = descriptor_legal(
        table_store.entry.action.validator,
        table_store.entry.action.csum_kind,
        table_store.entry.action.min_len
    );
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !awready && !wready && !arready && !bvalid && !rvalid);

  // response channels hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rresp
  ) && $stable(
      rdata
  ));

  // one transaction of each kind at a time
  a_no_write_while_responding :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !awready && !wready);
  a_no_read_while_responding :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !arready);
  a_commands_block_reads :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy |-> !arready);

  // no commit or other write can overtake a table command before its entry is stored
  a_commands_block_writes :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy |-> !awready && !wready);

  // commit against the shadow epochs
  a_commit_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write_q |-> bvalid && (bresp == (commit_refused_q ? RESP_SLVERR : RESP_OKAY)));
  a_register_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) active == register_epoch);
  a_admission_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) (admit != '0) |-> admit_epoch == stamp_epoch);

  // in-flight counts and drain
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    a_inflight_count :
    assert property (@(posedge clk) disable iff (!rst_n) inflight[e] == count[e]);
    a_depart_admitted :
    assert property (@(posedge clk) disable iff (!rst_n) departs[e] <= count[e]);
  end

  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> drain_busy);
  a_drain_released :
  assert property (@(posedge clk) disable iff (!rst_n) !drain |-> !drain_busy);

  // table changes stay outside the active epoch and the drain
  a_match_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !drain && !active_change(
      match_old.tag, table_store.tag, match_old.entry != table_store.entry, register_epoch
  ));
  a_profile_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !profile_bad);

  a_hash_good :
  assert property (@(posedge clk) disable iff (!rst_n) hash_good == hash_good_expected);
  a_hash_limits :
  assert property (@(posedge clk) disable iff (!rst_n) hash_in_limits == '1);

  // the match bank and the roots start from zero, so only a refused write could store a
  // descriptor that breaks its limits
  a_descriptor_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (root_legal == '1) && (!table_write || action_legal));

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_taken);
  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && drain);

  // second pass mode: changed only by an accepted write, each followed by one clear
  logic pass_enable_q;
  logic pass_write_q;

  // $past would keep the values from before a reset of one cycle, so reset clears these copies
  // as it clears the mode register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_enable_q <= 1'b0;
      pass_write_q  <= 1'b0;
    end else begin
      pass_enable_q <= pass_enable;
      pass_write_q  <= pass_write;
    end
  end

  a_mode_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_enable != pass_enable_q |-> pass_write_q);

  a_clear_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_clear == pass_write_q);

  a_write_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pass_write |-> block_empty && (inflight == '0));

endmodule

bind rpe_cfg rpe_cfg_checker #(
    .INFLIGHT_W(INFLIGHT_W)
) u_cfg_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .awvalid     (s_axil_awvalid),
    .awready     (s_axil_awready),
    .aw_word     (s_axil_awaddr[11:2]),
    .wvalid      (s_axil_wvalid),
    .wready      (s_axil_wready),
    .w_commit    (s_axil_wdata[0]),
    .bvalid      (s_axil_bvalid),
    .bready      (s_axil_bready),
    .bresp       (s_axil_bresp),
    .arready     (s_axil_arready),
    .rvalid      (s_axil_rvalid),
    .rready      (s_axil_rready),
    .rdata       (s_axil_rdata),
    .rresp       (s_axil_rresp),
    .active      (active),
    .drain_busy  (drain_busy),
    .digest_busy (digest_busy),
    .cmd_busy    (cmd_busy),
    .admit       (epoch.admit),
    .admit_epoch (epoch.admit_epoch),
    .depart      (epoch.depart),
    .depart_epoch(epoch.depart_epoch),
    .inflight    (inflight),
    .table_write (tbl.wr_en),
    .table_stage (tbl.wr_stage),
    .table_index (tbl.wr_index),
    .table_store (tbl.wr_store),
    .root        (prof.root),
    .flag        (prof.flag),
    .tlv         (prof.tlv),
    .hash        (prof.hash),
    .hash_good   (prof.hash_good),
    .pass_write  (pass_write),
    .block_empty (block_empty),
    .pass_enable (pass_enable),
    .pass_clear  (pass_clear)
);
