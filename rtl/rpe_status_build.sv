module rpe_status_build
  import rpe_pkg::*;
#(
    parameter int PASS = 0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the walk state past the last stage still holds the window, descriptor and records
    input  slot_t   slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output status_t status
);

  logic no_root;

  assign no_root = slot.exc == EXC_NO_ROOT;

  always_comb begin
    status            = '0;
    status.exc        = slot.exc;
    status.epoch      = slot.epoch;
    status.trunc      = slot.trunc;
    status.mac_err    = slot.mac_err;
    status.gap        = slot.gap;
    status.full       = slot.full;
    status.parity_err = slot.parity_err;
    status.win_len    = slot.win_len;

    // walk position, all zero without a root
    if (!no_root) begin
      status.stop_node   = slot.stop_node;
      status.stop_cursor = slot.stop_cursor;
      status.hdr_count   = slot.hdr_count;
      status.depth       = slot.depth;
    end

    // handover point, the cursor of the resuming node in a head lane and the base of the second
    // window in the second-pass lane
    if (slot.resumed) begin
      status.resumed       = 1'b1;
      status.resume_stage  = slot.resume_stage;
      status.resume_cursor = (PASS != 0) ? slot.base : slot.cursor;
    end

    if (slot.exc == EXC_CONDITION) begin
      status.cond_code = slot.cond_code;
    end

    if (slot.exc == EXC_VALIDATION) begin
      status.ext.validator       = slot.validator;
      status.ext.validation_rule = slot.validation_rule;
    end

    // every region registered by the walk is reported unparsed
    for (int k = 0; k < STAGES; k++) begin
      if (slot.regions[k].valid && !no_root) begin
        status.region_valid[k]  = 1'b1;
        status.region[k].offset = slot.regions[k].offset;
        status.region[k].length = slot.regions[k].length;
      end
    end
    status.tlv_unparsed = |status.region_valid;
  end

endmodule
