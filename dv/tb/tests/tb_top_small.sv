module tb_top_small;
  ks_tb_harness harness ();
endmodule
