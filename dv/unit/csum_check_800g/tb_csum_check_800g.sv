module tb_csum_check_800g;

  tb_csum_check tb ();

endmodule
