module tb_top_many;
  ks_tb_harness #(.TEST("many")) harness ();
endmodule
