module tb_ks_skid;

  localparam int WIDTH = 24;
  localparam int PHASE_CYCLES = 2000;
  localparam int WATCHDOG = 6 * PHASE_CYCLES;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  int               cycle = 0;
  int               errors = 0;
  int               in_percent = 50;
  int               out_percent = 50;
  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [WIDTH-1:0] model             [$];
  int               stream_cycles = 0;
  int               stream_moves = 0;
  bit               streaming = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ks_skid: watchdog at cycle %0d", cycle);
  end

  ks_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  // a new word only once the last one was taken at the clock edge
  bit in_taken = 1'b0;

  always @(posedge clk) in_taken <= in_valid && in_ready;

  always @(negedge clk) begin
    if (!in_valid || in_taken) begin
      in_valid <= $urandom_range(99) < in_percent;
      in_data  <= WIDTH'($urandom);
    end
    out_ready <= $urandom_range(99) < out_percent;
  end

  // two words fit, the output register and the skid register
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready || out_valid) begin
        $error("handshake open in reset (ready %b valid %b)", in_ready, out_valid);
        errors++;
      end
      model.delete();
    end else begin
      if (in_ready !== (model.size() < 2)) begin
        $error("ready %b with %0d words held", in_ready, model.size());
        errors++;
      end
      if (out_valid !== (model.size() > 0)) begin
        $error("valid %b with %0d words held", out_valid, model.size());
        errors++;
      end else if (out_valid && out_data !== model[0]) begin
        $error("out %h, expected %h", out_data, model[0]);
        errors++;
      end
      if (streaming) begin
        stream_cycles++;
        if (out_valid && out_ready) stream_moves++;
      end
      if (out_valid && out_ready) void'(model.pop_front());
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

  task automatic phase(input int in_rate, input int out_rate, input bit resets);
    in_percent  = in_rate;
    out_percent = out_rate;
    for (int i = 0; i < PHASE_CYCLES; i++) begin
      @(negedge clk);
      if (resets && $urandom_range(99) == 0) rst_n = 1'b0;
      else if (!rst_n && $urandom_range(2) == 0) rst_n = 1'b1;
    end
    @(negedge clk) rst_n = 1'b1;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    phase(50, 50, 1'b0);
    phase(90, 20, 1'b0);
    phase(20, 90, 1'b0);
    phase(60, 60, 1'b1);
    streaming = 1'b1;
    phase(100, 100, 1'b0);
    if (stream_moves < stream_cycles - 2) begin
      $error("%0d transfers in %0d streaming cycles", stream_moves, stream_cycles);
      errors++;
    end
    if (errors == 0) $display("PASS tb_ks_skid");
    else $display("FAIL tb_ks_skid %0d errors", errors);
    $finish;
  end

endmodule
