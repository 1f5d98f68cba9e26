module tb_ks_rr_arb;

  localparam int CASES = 4;
  localparam int SIZES[CASES] = '{1, 3, 4, 9};
  localparam int CYCLES = 6000;
  localparam int WATCHDOG = CYCLES + 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ks_rr_arb: watchdog at cycle %0d", cycle);
  end

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int N = SIZES[c];
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

    logic [          N-1:0] request = '0;
    logic                   advance = 1'b0;
    logic [          N-1:0] grant;
    logic [INDEX_WIDTH-1:0] grant_index;
    logic                   grant_valid;
    int                     last_winner = N - 1;
    int                     passed_over         [N];

    ks_rr_arb #(
        .N(N)
    ) dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_request    (request),
        .i_advance    (advance),
        .o_grant      (grant),
        .o_grant_index(grant_index),
        .o_grant_valid(grant_valid)
    );

    // requests persist until served, with some dropped and some added at random
    always @(negedge clk) begin
      logic [N-1:0] next;
      next = request;
      if (grant_valid && advance) next[grant_index] = $urandom_range(3) == 0;
      for (int i = 0; i < N; i++) begin
        if ($urandom_range(15) == 0) next[i] = ~next[i];
      end
      request <= next;
      advance <= 1'b0;
      #1 advance <= grant_valid && $urandom_range(3) != 0;
    end

    // independent model: the first requester after the last winner, wrapping around
    always @(posedge clk) begin
      if (!rst_n) begin
        last_winner = N - 1;
        foreach (passed_over[i]) passed_over[i] = 0;
      end else begin
        int expected;
        expected = -1;
        for (int step = 1; step <= N; step++) begin
          int candidate;
          candidate = (last_winner + step) % N;
          if (expected < 0 && request[candidate]) expected = candidate;
        end
        if (grant_valid !== (expected >= 0)) begin
          $error("N=%0d: grant valid %b for requests %b", N, grant_valid, request);
          errors++;
        end
        if (expected >= 0 && (grant !== N'(1) << expected || grant_index !== INDEX_WIDTH'(expected)))
        begin
          $error("N=%0d: grant %b index %0d for requests %b after %0d, expected %0d", N, grant,
                 grant_index, request, last_winner, expected);
          errors++;
        end
        if (expected < 0 && grant !== '0) begin
          $error("N=%0d: grant %b with no request", N, grant);
          errors++;
        end
        // nobody who keeps asking is passed over N times
        if (advance && expected >= 0) begin
          for (int i = 0; i < N; i++) begin
            if (i == expected || !request[i]) passed_over[i] = 0;
            else passed_over[i]++;
            if (passed_over[i] >= N) begin
              $error("N=%0d: requester %0d passed over %0d times", N, i, passed_over[i]);
              errors++;
            end
          end
          last_winner = expected;
        end
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
      if ($urandom_range(499) == 0) rst_n = 1'b0;
      else if (!rst_n) rst_n = 1'b1;
    end
    if (errors == 0) $display("PASS tb_ks_rr_arb");
    else $display("FAIL tb_ks_rr_arb %0d errors", errors);
    $finish;
  end

endmodule
