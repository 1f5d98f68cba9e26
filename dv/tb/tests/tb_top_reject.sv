module tb_top_reject;
  ks_tb_harness #(.TEST("reject")) harness ();
endmodule
