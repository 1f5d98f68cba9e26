module tb_top_stall_resume;
  ks_tb_harness #(.TEST("stall_resume")) harness ();
endmodule
