module tb_top_code_swap;
  ks_tb_harness #(.TEST("code_swap")) harness ();
endmodule
