module tb_top_die_contention;
  ks_tb_harness #(.TEST("die_contention")) harness ();
endmodule
