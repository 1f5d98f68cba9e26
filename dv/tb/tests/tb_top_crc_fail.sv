module tb_top_crc_fail;
  ks_tb_harness #(.TEST("crc_fail")) harness ();
endmodule
