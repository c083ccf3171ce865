module tb_stats_800g;

  tb_stats tb ();

endmodule
