package rpe_formal_pkg;
  import rpe_pkg::*;

  function automatic logic region_inside(region_t region, logic [WIN_LEN_W-1:0] win_len);
    return !region.valid || (region.length != '0 &&
        10'(region.offset) + 10'(region.length) <= 10'(win_len));
  endfunction

  // a valid slot between stages: window length, running cursor and every TLV region inside the
  // window. each stage assumes this of the slot it takes in
  function automatic logic slot_held(slot_t slot);
    slot_held = slot.win_len <= WIN_LEN_W'(WINDOW_BYTES) &&
        (!slot.running || slot.cursor <= slot.win_len);
    for (int k = 0; k < STAGES; k++) begin
      if (!region_inside(slot.regions[k], slot.win_len)) slot_held = 1'b0;
    end
  endfunction

  // the same at the input of stage `stage` of a lane. a head lane slot holds no region of that
  // stage or later, and a handed-over one stopped there with its cursor inside the head window
  // and no region from its resume stage on. a second-pass slot keeps the head window regions of
  // the stages below its resume stage, so only the later ones are held to the second window
  function automatic logic slot_held_at(slot_t slot, int pass, int stage);
    slot_held_at = slot.win_len <= WIN_LEN_W'(WINDOW_BYTES) &&
        (!slot.running || slot.cursor <= slot.win_len);
    if (pass == 0) begin
      if (slot.resumed) begin
        slot_held_at &= !slot.running && slot.cursor <= slot.win_len &&
            int'(slot.resume_stage) < stage;
      end
      for (int k = 0; k < STAGES; k++) begin
        if (!region_inside(slot.regions[k], slot.win_len)) slot_held_at = 1'b0;
        if (slot.regions[k].valid && (k >= stage ||
            (slot.resumed && k >= int'(slot.resume_stage)))) begin
          slot_held_at = 1'b0;
        end
      end
    end else begin
      for (int k = 0; k < STAGES; k++) begin
        if (k >= int'(slot.resume_stage) && !region_inside(slot.regions[k], slot.win_len)) begin
          slot_held_at = 1'b0;
        end
      end
    end
  endfunction

endpackage
