module tb_top_late_response;
  ks_tb_harness #(.TEST("late_response")) harness ();
endmodule
