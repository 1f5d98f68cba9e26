module tb_top_cq_full;
  ks_tb_harness #(.TEST("cq_full")) harness ();
endmodule
