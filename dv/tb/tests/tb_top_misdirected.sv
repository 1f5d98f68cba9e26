module tb_top_misdirected;
  ks_tb_harness #(.TEST("misdirected")) harness ();
endmodule
