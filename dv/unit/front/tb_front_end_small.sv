module tb_front_end_small;

  tb_front_end #(
      .NUM_TAGS (32),
      .NUM_CORES(1),
      .NUM_PORTS(2),
      .NUM_SLOTS(4),
      .NAME     ("tb_front_end_small")
  ) bench ();

endmodule
