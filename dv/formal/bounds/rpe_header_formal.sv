module rpe_header_formal
  import rpe_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            advance,
    input logic                            pass_enable,
    input slot_t                           slot_in,
    input match_rsp_t                      match_rsp,
    input flag_store_t [FLAG_PROFILES-1:0] flag_prof,
    input tlv_store_t  [ TLV_PROFILES-1:0] tlv_prof,
    input logic [HASH_PROFILES-1:0][EPOCHS-1:0] hash_member,
    input logic [HASH_PROFILES-1:0] hash_good
);

  // the first stage, or the last one, which ends every walk it takes
`ifdef RPE_LAST_STAGE
  localparam int STAGE = STAGES - 1;
`else
  localparam int STAGE = 0;
`endif

  // a head lane stage, or one of the second-pass lane
`ifdef RPE_SECOND_PASS
  localparam int PASS = 1;
`else
  localparam int PASS = 0;
`endif

  slot_t      slot_out;
  match_req_t match_req;

  rpe_parse_stage #(
      .STAGE(STAGE),
      .PASS (PASS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .pass_enable(pass_enable),
      .slot_in  (slot_in),
      .slot_out (slot_out),
      .match_req(match_req),
      .match_rsp(match_rsp),
      .flag_prof  (flag_prof),
      .tlv_prof   (tlv_prof),
      .hash_member(hash_member),
      .hash_good  (hash_good)
  );

endmodule
