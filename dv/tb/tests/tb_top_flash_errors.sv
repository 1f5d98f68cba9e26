module tb_top_flash_errors;
  ks_tb_harness #(.TEST("flash_errors")) harness ();
endmodule
