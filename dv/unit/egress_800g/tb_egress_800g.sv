module tb_egress_800g;

  tb_egress tb ();

endmodule
