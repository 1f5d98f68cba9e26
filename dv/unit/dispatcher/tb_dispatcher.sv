module tb_dispatcher;

  localparam int WATCHDOG_CYCLES = 500000;

  logic clk = 1'b0;
  logic large_done;
  logic small_done;
  int   large_errors;
  int   small_errors;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_dispatcher watchdog at cycle %0d", cycle);
  end

  // large and small builds side by side
  dispatcher_bench #(
      .NUM_CORES(4),
      .NUM_SLOTS(16),
      .SCHEDULE_LATENCY(1),
      .SEED(11)
  ) large_build (
      .clk   (clk),
      .done  (large_done),
      .errors(large_errors)
  );

  dispatcher_bench #(
      .NUM_CORES(1),
      .NUM_SLOTS(4),
      .SCHEDULE_LATENCY(2),
      .JOBS(120),
      .SEED(12)
  ) small_build (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  initial begin
    wait (large_done === 1'b1 && small_done === 1'b1);
    if (large_errors + small_errors == 0) $display("PASS tb_dispatcher");
    else $display("FAIL tb_dispatcher %0d errors", large_errors + small_errors);
    $finish;
  end

endmodule
