module tb_ks_onehot_enc;

  localparam int CASES = 4;
  localparam int SIZES[CASES] = '{1, 2, 5, 16};

  int errors = 0;
  int checks = 0;

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int N = SIZES[c];
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

    logic [          N-1:0] onehot = '0;
    logic [INDEX_WIDTH-1:0] index;

    ks_onehot_enc #(
        .N(N)
    ) dut (
        .i_onehot(onehot),
        .o_index (index)
    );

    // every one-hot input, and zero
    initial begin
      for (int i = 0; i <= N; i++) begin
        onehot = (i == N) ? '0 : N'(1) << i;
        #1;
        if (index !== INDEX_WIDTH'((i == N) ? 0 : i)) begin
          $error("N=%0d: input %b gave %0d", N, onehot, index);
          errors++;
        end
        checks++;
      end
    end
  end

  initial begin
    #40;
    if (checks != 1 + 2 + 5 + 16 + CASES) begin
      $error("%0d checks made", checks);
      errors++;
    end
    if (errors == 0) $display("PASS tb_ks_onehot_enc");
    else $display("FAIL tb_ks_onehot_enc %0d errors", errors);
    $finish;
  end

endmodule
