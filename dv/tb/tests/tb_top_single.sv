module tb_top_single;
  ks_tb_harness #(.TEST("single")) harness ();
endmodule
