module tb_top_large_cal;
  ks_tb_harness #(.TEST("cal_swap_large"), .LARGE(1)) harness ();
endmodule
