module rpe_tlv_merge
  import rpe_pkg::*;
#(
    parameter int ENGINES = TLV_ENGINES
) (
    input status_t                            walk_status,
    input region_t [ENGINES-1:0]              region,
    input logic    [ENGINES-1:0][STAGE_W-1:0] region_stage,
    input logic    [ENGINES-1:0]              parsed,
    input exc_e    [ENGINES-1:0]              exc,

    output status_t                           status,
    output logic    [ STAGES-1:0]             group_keep,
    output logic    [ENGINES-1:0][STAGES-1:0] group_after,
    output logic    [ENGINES-1:0]             engine_keep
);

  // first failing region, engine 0 ahead of engine 1
  logic                stopped;
  logic [ STAGE_W-1:0] stop_stage;
  logic [  NODE_W-1:0] stop_node;
  logic [CURSOR_W-1:0] stop_cursor;
  logic [ DEPTH_W-1:0] stop_depth;
  exc_e                stop_exc;
  logic [ ENGINES-1:0] failed;

  always_comb begin
    stopped     = 1'b0;
    stop_stage  = '0;
    stop_node   = '0;
    stop_cursor = '0;
    stop_depth  = '0;
    stop_exc    = EXC_NONE;
    engine_keep = '1;
    for (int e = 0; e < ENGINES; e++) begin
      failed[e] = parsed[e] && (exc[e] != EXC_NONE);
      if (stopped) begin
        engine_keep[e] = 1'b0;
      end else if (failed[e]) begin
        stopped     = 1'b1;
        stop_stage  = region_stage[e];
        stop_node   = region[e].node_id;
        stop_cursor = region[e].cursor;
        stop_depth  = region[e].depth;
        stop_exc    = exc[e];
      end
    end
  end

  // rule records of later stages, and the regions they follow
  always_comb begin
    for (int k = 0; k < STAGES; k++) begin
      group_keep[k] = !stopped || (STAGE_W'(k) <= stop_stage);
      for (int e = 0; e < ENGINES; e++) begin
        group_after[e][k] = region[e].valid && (STAGE_W'(k) > region_stage[e]);
      end
    end
  end

  // status word
  always_comb begin
    status = walk_status;

    if (stopped) begin
      status.exc                 = stop_exc;
      status.stop_node           = stop_node;
      status.stop_cursor         = stop_cursor;
      status.hdr_count           = HDR_COUNT_W'(stop_stage) + HDR_COUNT_W'(1);
      status.depth               = stop_depth;
      status.cond_code           = '0;
      status.ext.validator       = VALID_NONE;
      status.ext.validation_rule = '0;
    end

    // a stop below the handover makes the first pass final
    if (stopped && walk_status.resumed && (stop_stage < walk_status.resume_stage)) begin
      status.resumed       = 1'b0;
      status.resume_stage  = '0;
      status.resume_cursor = '0;
    end

    // a parsed region leaves its slot, and so does every region past the stop
    for (int k = 0; k < STAGES; k++) begin
      if (!group_keep[k]) begin
        status.region_valid[k] = 1'b0;
        status.region[k]       = '0;
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (parsed[e]) begin
        status.region_valid[region_stage[e]] = 1'b0;
        status.region[region_stage[e]]       = '0;
      end
    end
    status.tlv_unparsed = |status.region_valid;
  end

endmodule
