package rpe_formal_pkg;
  import rpe_pkg::*;

  // a valid slot between stages: window length, running cursor and every TLV region inside the
  // window. each stage assumes this of the slot it takes in
  function automatic logic slot_held(slot_t slot);
    slot_held = slot.win_len <= WIN_LEN_W'(WINDOW_BYTES) &&
        (!slot.running || slot.cursor <= slot.win_len);
    for (int k = 0; k < STAGES; k++) begin
      if (slot.regions[k].valid && (slot.regions[k].length == '0 ||
          10'(slot.regions[k].offset) + 10'(slot.regions[k].length) > 10'(slot.win_len))) begin
        slot_held = 1'b0;
      end
    end
  endfunction

endpackage
