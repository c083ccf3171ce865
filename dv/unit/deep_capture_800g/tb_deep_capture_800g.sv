module tb_deep_capture_800g;

  tb_deep_capture tb ();

endmodule
