module tb_top_host_errors;
  ks_tb_harness #(.TEST("host_errors")) harness ();
endmodule
