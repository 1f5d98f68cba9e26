module tb_top_reset;
  ks_tb_harness #(.TEST("reset")) harness ();
endmodule
