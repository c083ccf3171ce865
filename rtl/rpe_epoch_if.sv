interface rpe_epoch_if;
  import rpe_pkg::*;

  logic                active;
  logic [SEGMENTS-1:0] admit;
  logic                admit_epoch;
  logic [SEGMENTS-1:0] depart;
  logic [SEGMENTS-1:0] depart_epoch;

  modport cfg(output active, input admit, admit_epoch, depart, depart_epoch);
  modport ingress(input active, output admit, admit_epoch);
endinterface
