module tb_top_erased;
  ks_tb_harness #(.TEST("erased")) harness ();
endmodule
