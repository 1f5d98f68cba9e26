module tb_top_dup_short;
  ks_tb_harness #(.TEST("dup_short")) harness ();
endmodule
