module tb_ks_fifo;

  localparam int CASES = 7;
  localparam int WIDTHS[CASES] = '{8, 12, 16, 20, 16, 40, 72};
  localparam int DEPTHS[CASES] = '{1, 4, 5, 6, 37, 600, 64};
  localparam bit RAMS[CASES] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};
  localparam int PHASE_CYCLES = 1500;
  localparam int PHASES = 6;
  localparam int WATCHDOG = 40000;

  // ram-backed cases answer a push after this many cycles
  localparam int RAM_LATENCY = 3;

  typedef enum int {
    FILL,
    RANDOM,
    DRAIN,
    STREAM,
    RESET_BURSTS,
    SLOW_POP
  } phase_e;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  phase_e phase = FILL;
  int     cycle = 0;
  int     errors = 0;

  always #5 clk = ~clk;

  event check_rate;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ks_fifo: watchdog at cycle %0d", cycle);
  end

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int WIDTH = WIDTHS[c];
    localparam int DEPTH = DEPTHS[c];
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

    logic                   push_valid = 1'b0;
    logic                   push_ready;
    logic [      WIDTH-1:0] push_data = '0;
    logic                   pop_valid;
    logic                   pop_ready = 1'b0;
    logic [      WIDTH-1:0] pop_data;
    logic [COUNT_WIDTH-1:0] count;
    logic                   full;
    logic                   empty;
    logic [      WIDTH-1:0] model             [$];
    int                     waiting = 0;
    int                     stream_pops = 0;
    int                     stream_cycles = 0;

    ks_fifo #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .USE_RAM(RAMS[c])
    ) dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data (push_data),
        .o_pop_valid (pop_valid),
        .i_pop_ready (pop_ready),
        .o_pop_data  (pop_data),
        .o_count     (count),
        .o_full      (full),
        .o_empty     (empty)
    );

    bit push_taken = 1'b0;

    always @(posedge clk) push_taken <= push_valid && push_ready;

    // stimulus changes away from the sampling edge
    always @(negedge clk) begin
      int push_percent;
      int pop_percent;
      case (phase)
        FILL: begin
          push_percent = 90;
          pop_percent  = 10;
        end
        DRAIN: begin
          push_percent = 5;
          pop_percent  = 95;
        end
        STREAM: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        SLOW_POP: begin
          push_percent = 100;
          pop_percent  = 30;
        end
        default: begin
          push_percent = 50;
          pop_percent  = 50;
        end
      endcase
      // a valid stays up until taken, as a well-behaved source would do
      if (!push_valid || push_taken) begin
        push_valid <= $urandom_range(99) < push_percent;
        push_data  <= WIDTH'({$urandom, $urandom, $urandom});
      end
      pop_ready <= $urandom_range(99) < pop_percent;
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        if (push_ready || pop_valid) begin
          $error("case %0d: handshake open in reset (ready %b valid %b)", c, push_ready, pop_valid);
          errors++;
        end
        model.delete();
        waiting = 0;
      end else begin
        if (count !== COUNT_WIDTH'(model.size()) || full !== (model.size() == DEPTH) ||
            empty !== (model.size() == 0)) begin
          $error("case %0d: count %0d full %b empty %b, model holds %0d", c, count, full, empty,
                 model.size());
          errors++;
        end
        if (push_ready !== (model.size() < DEPTH)) begin
          $error("case %0d: push ready %b with %0d of %0d held", c, push_ready, model.size(),
                 DEPTH);
          errors++;
        end
        if (pop_valid && model.size() == 0) begin
          $error("case %0d: pop valid while empty", c);
          errors++;
        end else if (pop_valid && pop_data !== model[0]) begin
          $error("case %0d: popped %h, expected %h", c, pop_data, model[0]);
          errors++;
        end
        waiting = (model.size() != 0 && !pop_valid) ? waiting + 1 : 0;
        if (waiting > (RAMS[c] ? RAM_LATENCY : 0)) begin
          $error("case %0d: %0d entries held but pop valid low for %0d cycles", c, model.size(),
                 waiting);
          errors++;
        end
        if (phase == STREAM && DEPTH > 1) begin
          stream_cycles++;
          if (pop_valid && pop_ready) stream_pops++;
        end
        if (pop_valid && pop_ready) void'(model.pop_front());
        if (push_valid && push_ready) model.push_back(push_data);
      end
    end

    // one pop a cycle while streaming, after the read latency
    always @(check_rate) begin
      if (DEPTH > 1 && stream_pops < stream_cycles - RAM_LATENCY - 1) begin
        $error("case %0d: %0d pops in %0d streaming cycles", c, stream_pops, stream_cycles);
        errors++;
      end
    end
  end

  // phases, with resets between them and in mid-traffic
  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (int p = 0; p < PHASES; p++) begin
      phase = phase_e'(p);
      for (int i = 0; i < PHASE_CYCLES; i++) begin
        @(negedge clk);
        if (phase == RESET_BURSTS && $urandom_range(99) == 0) rst_n = 1'b0;
        else if (!rst_n && $urandom_range(3) == 0) rst_n = 1'b1;
      end
      @(negedge clk) rst_n = 1'b1;
    end

    ->check_rate;
    #1;
    if (errors == 0) $display("PASS tb_ks_fifo");
    else $display("FAIL tb_ks_fifo %0d errors", errors);
    $finish;
  end

endmodule
