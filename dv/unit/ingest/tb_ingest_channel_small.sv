`timescale 1ns / 1ps

module tb_ingest_channel_small;

  tb_ingest_channel #(
      .PORTS (ks_pkg::SMALL_PORTS),
      .SLOTS (ks_pkg::SMALL_SLOTS),
      .TAGS  (ks_pkg::SMALL_TAGS),
      .SUFFIX("_small")
  ) bench ();

endmodule
