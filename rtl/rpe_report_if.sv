interface rpe_report_if;
  import rpe_pkg::*;

  walk_report_t report;

  modport lane(output report);
  modport sink(input report);
endinterface
