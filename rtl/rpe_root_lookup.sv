module rpe_root_lookup
  import rpe_pkg::*;
(
    input root_store_t [ROOTS-1:0] root,

    input logic                            epoch,
    input logic [SEGMENTS-1:0][PORT_W-1:0] port,

    output logic        [  SEGMENTS-1:0] hit,
    output root_entry_t [  SEGMENTS-1:0] entry,
    output logic                         parity_err,
    output logic        [ROOT_IDX_W-1:0] par_index
);

  localparam logic [ROOTS-1:0] LOWEST = ROOTS'(1);

  // lowest-indexed member of the epoch whose port set holds the port
  logic [SEGMENTS-1:0][ROOTS-1:0] match;
  logic [SEGMENTS-1:0][ROOTS-1:0] first;

  always_comb begin
    for (int s = 0; s < SEGMENTS; s++) begin
      for (int i = 0; i < ROOTS; i++) begin
        match[s][i] = root[i].tag.member[epoch] && root[i].entry.port_set[port[s]];
      end
      first[s] = match[s] & ~(match[s] - LOWEST);
      hit[s]   = |match[s];
      entry[s] = '0;
      for (int i = 0; i < ROOTS; i++) begin
        if (first[s][i]) begin
          entry[s] = entry[s] | root[i].entry;
        end
      end
    end
  end

  // every entry of the epoch in either copy is checked
  logic [ROOTS-1:0] entry_bad;

  always_comb begin
    for (int i = 0; i < ROOTS; i++) begin
      entry_bad[i] = (root[i].tag.member[epoch] || root[i].tag.member_check[epoch]) &&
          ((^root[i].entry) != root[i].tag.parity ||
           root[i].tag.member != root[i].tag.member_check);
    end
  end

  assign parity_err = |entry_bad;

  // lowest failing entry, for the parity report
  always_comb begin
    par_index = '0;
    for (int i = ROOTS - 1; i >= 0; i--) begin
      if (entry_bad[i]) begin
        par_index = ROOT_IDX_W'(i);
      end
    end
  end

endmodule
