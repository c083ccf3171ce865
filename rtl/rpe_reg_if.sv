interface rpe_reg_if;
  import rpe_pkg::*;

  // a write takes effect in the cycle wr_en is high
  logic                  wr_en;
  logic [REG_WORD_W-1:0] wr_word;
  logic [          31:0] wr_data;
  logic                  wr_error;

  // read data is sampled in the cycle rd_en is high
  logic                  rd_en;
  logic [REG_WORD_W-1:0] rd_word;
  logic [          31:0] rd_data;
  logic                  rd_error;

  modport host(output wr_en, wr_word, wr_data, rd_en, rd_word, input wr_error, rd_data, rd_error);
  modport block(input wr_en, wr_word, wr_data, rd_en, rd_word, output wr_error, rd_data, rd_error);
endinterface
