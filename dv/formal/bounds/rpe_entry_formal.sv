module rpe_entry_formal
  import rpe_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             advance,
    input head_t                            head_in,
    input match_rsp_t  [STAGES-1:0]         match_rsp,
    input root_store_t [ROOTS-1:0]          root_prof,
    input flag_store_t [FLAG_PROFILES-1:0]  flag_prof,
    input tlv_store_t  [TLV_PROFILES-1:0]   tlv_prof,
    input hash_store_t [HASH_PROFILES-1:0]  hash_prof,
    input logic        [HASH_PROFILES-1:0]  hash_good
);

  rpe_head_if     head ();
  rpe_match_if    match ();
  rpe_prof_if     prof ();
  rpe_lane_out_if out ();
  rpe_report_if   report ();

  assign head.head  = head_in;
  assign match.rsp  = match_rsp;
  assign prof.root  = root_prof;
  assign prof.flag  = flag_prof;
  assign prof.tlv   = tlv_prof;
  assign prof.hash  = hash_prof;
  assign prof.hash_good = hash_good;

  // the stages, engines and tail are cut out, and only the entry slot is checked
  rpe_lane u_lane (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .head   (head),
      .match  (match),
      .prof   (prof),
      .out    (out),
      .report (report)
  );

endmodule
