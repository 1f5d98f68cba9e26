module tb_top_timeout;
  ks_tb_harness #(.TEST("timeout")) harness ();
endmodule
