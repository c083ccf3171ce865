interface rpe_lane_out_if;
  import rpe_pkg::*;

  lane_out_t out;

  modport source(output out);
  modport sink(input out);
endinterface
