`timescale 1ns / 1ps

module tb_soft_buffer_small;

  tb_soft_buffer #(
      .PORTS (ks_pkg::SMALL_PORTS),
      .SLOTS (ks_pkg::SMALL_SLOTS),
      .SUFFIX("_small")
  ) bench ();

endmodule
