module tb_csum_check_small_800g;

  tb_csum_check tb ();

endmodule
