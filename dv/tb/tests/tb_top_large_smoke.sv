module tb_top_large_smoke;
  ks_tb_harness #(.TEST("large_smoke"), .LARGE(1)) harness ();
endmodule
