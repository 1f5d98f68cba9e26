`timescale 1ns / 1ps

module tb_ks_model;

  import "DPI-C" function int ks_model_selftest();
  `include "dv/model/ks_model_dpi.svh"

  localparam int WATCHDOG_CYCLES = 1000;

  logic clk = 1'b0;
  int errors = 0;
  int cycles = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "tb_ks_model watchdog");
  end

  initial begin
    int handle;
    int selftest_errors;

    // dpi bindings as the testbenches declare them
    if (ks_crc32c_string("123456789") != 32'hE306_9283) begin
      $error("crc-32c of 123456789 over DPI");
      errors++;
    end
    if (ks_code_load_default(0) != 0 || ks_code_param(0, 1) != 256 ||
        ks_code_image_word(0, 0) != 32'h0090_1001) begin
      $error("default code over DPI");
      errors++;
    end
    handle = ks_frame_new(0, 5, 0, 32'd7);
    if (handle < 0) begin
      $error("no frame over DPI");
      errors++;
    end else begin
      if (ks_frame_plane_word(handle, 0, 0, 0) == ks_frame_codeword_word(handle, 0)) begin
        $error("replica A arrives unscrambled");
        errors++;
      end
      void'(ks_frame_free(handle));
    end

    if (ks_sense_offsets(32'h100_0A14, 1, 1, -30) != 32'hE2_EC_F6 || ks_sense_record(32'hE2_E2_E2) != 32'h1E2 ||
        ks_track_step(32'd64, 32'd16, 16, 2, 16) != 8) begin
      $error("tracking calls over DPI");
      errors++;
    end

    selftest_errors = ks_model_selftest();
    if (selftest_errors != 0) $error("%0d model self-test errors", selftest_errors);
    errors += selftest_errors;

    if (errors == 0) $display("PASS tb_ks_model");
    else $display("FAIL tb_ks_model %0d errors", errors);
    $finish;
  end

endmodule
