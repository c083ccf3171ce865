module tb_cfg_800g;

  tb_cfg tb ();

endmodule
