interface rpe_tbl_if;
  import rpe_pkg::*;

  logic                           wr_en;
  logic         [    STAGE_W-1:0] wr_stage;
  logic         [ENTRY_IDX_W-1:0] wr_index;
  match_store_t                   wr_store;
  logic         [    STAGE_W-1:0] rd_stage;
  logic         [ENTRY_IDX_W-1:0] rd_index;
  match_store_t                   rd_store;

  modport cfg(output wr_en, wr_stage, wr_index, wr_store, rd_stage, rd_index, input rd_store);
  modport bank(input wr_en, wr_stage, wr_index, wr_store, rd_stage, rd_index, output rd_store);
endinterface
