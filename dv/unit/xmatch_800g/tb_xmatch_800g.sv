module tb_xmatch_800g;

  tb_xmatch tb ();

endmodule
