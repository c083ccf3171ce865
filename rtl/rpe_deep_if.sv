interface rpe_deep_if;
  import rpe_pkg::*;

  // request, sampled in advancing cycles
  logic                  read;
  logic [DEEP_IDX_W-1:0] index;

  // entry contents one advancing cycle after the request, held until the next read
  // data byte b is packet byte WINDOW_BYTES + b, and bytes at or past count are zero
  logic [    DEEP_W-1:0] data;
  logic [DEEP_LEN_W-1:0] count;
  logic                  ended;
  logic                  trunc;

  modport capture(input read, index, output data, count, ended, trunc);
  modport handover(output read, index, input data, count, ended, trunc);
endinterface
