module tb_ks_popcount;

  localparam int CASES = 5;
  localparam int WIDTHS[CASES] = '{1, 2, 7, 64, 4096};
  localparam int VECTORS = 300;

  int errors = 0;

  function automatic int reference_count(input logic [4095:0] bits, input int width);
    int ones;
    ones = 0;
    for (int i = 0; i < width; i++) ones += int'(bits[i]);
    return ones;
  endfunction

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int WIDTH = WIDTHS[c];
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1);

    logic [      WIDTH-1:0] bits = '0;
    logic [COUNT_WIDTH-1:0] count;

    ks_popcount #(
        .WIDTH(WIDTH)
    ) dut (
        .i_bits (bits),
        .o_count(count)
    );

    // all zeros, all ones, then random words of random density
    initial begin
      for (int v = 0; v < VECTORS; v++) begin
        logic [4095:0] word;
        int            density;
        density = $urandom_range(100);
        for (int i = 0; i < 4096; i++) word[i] = $urandom_range(99) < density;
        if (v == 0) word = '0;
        if (v == 1) word = '1;
        bits = WIDTH'(word);
        #1;
        if (count !== COUNT_WIDTH'(reference_count(4096'(bits), WIDTH))) begin
          $error("width %0d: counted %0d, expected %0d", WIDTH, count, reference_count(4096'(bits),
                                                                                       WIDTH));
          errors++;
        end
      end
    end
  end

  initial begin
    #(VECTORS + 10);
    if (errors == 0) $display("PASS tb_ks_popcount");
    else $display("FAIL tb_ks_popcount %0d errors", errors);
    $finish;
  end

endmodule
