interface rpe_head_if;
  import rpe_pkg::*;

  head_t head;

  modport source(output head);
  modport sink(input head);
endinterface
