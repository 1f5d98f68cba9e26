module tb_top_large;
  ks_tb_harness #(.LARGE(1), .PREFIX("large_")) harness ();
endmodule
