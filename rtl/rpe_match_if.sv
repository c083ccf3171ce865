interface rpe_match_if #(
    parameter int STAGES = rpe_pkg::STAGES
);
  import rpe_pkg::*;

  match_req_t [STAGES-1:0] req;
  match_rsp_t [STAGES-1:0] rsp;

  modport lane(output req, input rsp);
  modport bank(input req, output rsp);
endinterface
