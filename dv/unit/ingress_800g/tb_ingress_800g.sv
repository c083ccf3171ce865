module tb_ingress_800g;

  tb_ingress tb ();

endmodule
