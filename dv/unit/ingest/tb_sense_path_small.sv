`timescale 1ns / 1ps

module tb_sense_path_small;

  tb_sense_path #(
      .PORTS(ks_pkg::SMALL_PORTS),
      .SLOTS(ks_pkg::SMALL_SLOTS),
      .TAGS (ks_pkg::SMALL_TAGS),
      .NAME ("tb_sense_path_small")
  ) bench ();

endmodule
