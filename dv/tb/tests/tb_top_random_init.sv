module tb_top_random_init;
  ks_tb_harness #(.TEST("random_init")) harness ();
endmodule
