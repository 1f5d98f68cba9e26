module tb_ks_fifo_fold;

  localparam int CASES = 3;
  localparam int DEPTHS[CASES] = '{1, 5, 6};
  localparam int WIDTH = 16;
  localparam int WATCHDOG = 2000;

  logic clk = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   finished = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ks_fifo_fold: watchdog at cycle %0d", cycle);
  end

  // A pointer past the last entry is reachable only from an arbitrary start state, so it is forced
  // here. The expected entry is the pointer with its top bit cleared.
  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int DEPTH = DEPTHS[c];
    localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

    logic                     rst_n = 1'b0;
    logic                     push_valid = 1'b0;
    logic                     push_ready;
    logic [        WIDTH-1:0] push_data = '0;
    logic                     pop_valid;
    logic                     pop_ready = 1'b0;
    logic [        WIDTH-1:0] pop_data;
    logic [  COUNT_WIDTH-1:0] count;
    logic                     full;
    logic                     empty;
    logic [        WIDTH-1:0] stored            [DEPTH];
    logic [POINTER_WIDTH-1:0] saved;
    logic [POINTER_WIDTH-1:0] forced;
    logic [        WIDTH-1:0] written;

    ks_fifo #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .USE_RAM(1'b0)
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

    function automatic int folded(int pointer);
      return (pointer >= DEPTH) ? pointer & ~(1 << (POINTER_WIDTH - 1)) : pointer;
    endfunction

    initial begin
      repeat (3) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;

      // fill every entry with its own value
      for (int i = 0; i < DEPTH; i++) begin
        stored[i]  = {8'($urandom), 8'(i)};
        push_valid = 1'b1;
        push_data  = stored[i];
        @(negedge clk);
        if (!push_ready && i < DEPTH - 1) begin
          $error("depth %0d: push ready low after %0d pushes", DEPTH, i + 1);
          errors++;
        end
      end
      push_valid = 1'b0;
      @(negedge clk);
      if (!full || !pop_valid || pop_data !== stored[0]) begin
        $error("depth %0d: full %b valid %b head %h after filling, expected %h", DEPTH, full,
               pop_valid, pop_data, stored[0]);
        errors++;
      end

      // Reads past the end, each forced and released within half a cycle, so that the queue's
      // own checks at the clock edge see its head unchanged.
      saved = dut.g_flops.rd_ptr_r;
      for (int pointer = DEPTH; pointer < 2 ** POINTER_WIDTH; pointer++) begin
        forced = POINTER_WIDTH'(pointer);
        force dut.g_flops.rd_ptr_r = forced;
        #1;
        if (pop_data !== stored[folded(pointer)]) begin
          $error("depth %0d: read pointer %0d gave %h, expected entry %0d (%h)", DEPTH, pointer,
                 pop_data, folded(pointer), stored[folded(pointer)]);
          errors++;
        end
      end
      force dut.g_flops.rd_ptr_r = saved;
      release dut.g_flops.rd_ptr_r;

      // drain, then a write past the end
      pop_ready = 1'b1;
      repeat (DEPTH) @(negedge clk);
      pop_ready = 1'b0;
      if (!empty) begin
        $error("depth %0d: count %0d after draining", DEPTH, count);
        errors++;
      end
      saved  = dut.g_flops.wr_ptr_r;
      forced = POINTER_WIDTH'(DEPTH);
      force dut.g_flops.wr_ptr_r = forced;
      written = ~stored[folded(DEPTH)];
      push_valid = 1'b1;
      push_data = written;
      @(negedge clk) push_valid = 1'b0;
      force dut.g_flops.wr_ptr_r = saved;
      release dut.g_flops.wr_ptr_r;
      saved  = dut.g_flops.rd_ptr_r;
      forced = POINTER_WIDTH'(folded(DEPTH));
      force dut.g_flops.rd_ptr_r = forced;
      #1;
      if (pop_data !== written) begin
        $error("depth %0d: write at pointer %0d left entry %0d at %h, expected %h", DEPTH, DEPTH,
               folded(DEPTH), pop_data, written);
        errors++;
      end
      force dut.g_flops.rd_ptr_r = saved;
      release dut.g_flops.rd_ptr_r;

      // reset restores a working queue
      @(negedge clk) rst_n = 1'b0;
      @(negedge clk) rst_n = 1'b1;
      push_valid = 1'b1;
      push_data  = stored[0];
      @(negedge clk) push_valid = 1'b0;
      @(negedge clk);
      if (!pop_valid || pop_data !== stored[0] || count !== COUNT_WIDTH'(1)) begin
        $error("depth %0d: valid %b head %h count %0d after reset and one push", DEPTH, pop_valid,
               pop_data, count);
        errors++;
      end
      finished++;
    end
  end

  initial begin
    wait (finished == CASES);
    #1;
    if (errors == 0) $display("PASS tb_ks_fifo_fold");
    else $display("FAIL tb_ks_fifo_fold %0d errors", errors);
    $finish;
  end

endmodule
