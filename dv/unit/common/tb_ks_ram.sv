module tb_ks_ram;
  import ks_ram_pkg::*;

  localparam int CYCLES = 7000;
  localparam int WATCHDOG = CYCLES + 100;

  localparam int SP_CASES = 6;
  localparam int SP_WIDTHS[SP_CASES] = '{18, 256, 40, 144, 300, 64};
  localparam int SP_DEPTHS[SP_CASES] = '{100, 2560, 600, 1280, 20, 128};
  localparam bit SP_OUT_REGS[SP_CASES] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0};

  // the last three are packed two, two and four entries to a macro word
  localparam int RF_CASES = 8;
  localparam int RF_WIDTHS[RF_CASES] = '{46, 2048, 256, 40, 100, 32, 21, 13};
  localparam int RF_DEPTHS[RF_CASES] = '{16, 160, 640, 600, 70, 640, 1280, 700};
  localparam bit RF_OUT_REGS[RF_CASES] = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};

  logic clk = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ks_ram: watchdog at cycle %0d", cycle);
  end

  event check_counts;

  function automatic logic [2047:0] random_word();
    logic [2047:0] word;
    for (int i = 0; i < 64; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  typedef struct {
    int            due;
    bit            known;
    logic [2047:0] value;
  } expect_t;

  // one-port cases
  for (genvar c = 0; c < SP_CASES; c++) begin : g_sp
    localparam int WIDTH = SP_WIDTHS[c];
    localparam int DEPTH = SP_DEPTHS[c];
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int LATENCY = SP_OUT_REGS[c] ? 2 : 1;

    logic                     en = 1'b0;
    logic                     we = 1'b0;
    logic    [ADDR_WIDTH-1:0] addr = '0;
    logic    [     WIDTH-1:0] wdata = '0;
    logic    [     WIDTH-1:0] rdata;
    logic    [     WIDTH-1:0] model      [int];
    expect_t                  pending    [$];
    int                       reads = 0;

    ks_ram_1p #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(SP_OUT_REGS[c])
    ) dut (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    // fill every address once, then mix reads and writes
    always @(negedge clk) begin
      if (cycle < DEPTH) begin
        en   <= 1'b1;
        we   <= 1'b1;
        addr <= ADDR_WIDTH'(cycle);
      end else begin
        en <= $urandom_range(9) < 7;
        we <= $urandom_range(1);
        if ($urandom_range(3) != 0) addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
      end
      wdata <= WIDTH'(random_word());
    end

    always @(posedge clk) begin
      while (pending.size() != 0 && pending[0].due == cycle) begin
        if (pending[0].known && rdata !== WIDTH'(pending[0].value)) begin
          $error("1p case %0d: read %h, expected %h", c, rdata, WIDTH'(pending[0].value));
          errors++;
        end
        void'(pending.pop_front());
      end
      if (en && !we) begin
        pending.push_back('{cycle + LATENCY, model.exists(int'(addr)),
                          model.exists(int'(addr)) ? 2048'(model[int'(addr)]) : '0});
        reads++;
      end
      if (en && we) model[int'(addr)] = wdata;
    end

    always @(check_counts) begin
      if (reads < 1000) begin
        $error("1p case %0d: only %0d reads checked", c, reads);
        errors++;
      end
    end
  end

  // one-read one-write cases
  for (genvar c = 0; c < RF_CASES; c++) begin : g_rf
    localparam int WIDTH = RF_WIDTHS[c];
    localparam int DEPTH = RF_DEPTHS[c];
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int LATENCY = RF_OUT_REGS[c] ? 2 : 1;
    localparam int MACRO = rf_macro(WIDTH, DEPTH);
    localparam int PACK = use_flops(
        WIDTH, DEPTH
    ) ? 1 : rf_pack(
        WIDTH, DEPTH, RF_WIDTH[MACRO], RF_DEPTH[MACRO]
    );

    logic                     wr_en = 1'b0;
    logic    [ADDR_WIDTH-1:0] wr_addr = '0;
    logic    [     WIDTH-1:0] wr_data = '0;
    logic                     rd_en = 1'b0;
    logic    [ADDR_WIDTH-1:0] rd_addr = '0;
    logic    [     WIDTH-1:0] rd_data;
    logic    [     WIDTH-1:0] model          [int];
    expect_t                  pending        [$];
    int                       collisions = 0;
    int                       neighbours = 0;

    ks_ram_1r1w #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(RF_OUT_REGS[c])
    ) dut (
        .i_clk    (clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data)
    );

    always @(negedge clk) begin
      logic [ADDR_WIDTH-1:0] next_wr_addr;
      next_wr_addr = (cycle < DEPTH) ? ADDR_WIDTH'(cycle) : ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wr_en   <= cycle < DEPTH || $urandom_range(9) < 6;
      wr_addr <= next_wr_addr;
      wr_data <= WIDTH'(random_word());
      rd_en   <= $urandom_range(9) < 7;
      // A third of the reads hit the address being written and, where entries are packed, a third
      // hit the other entry of the same macro word.
      case ($urandom_range(
          2
      ))
        0: rd_addr <= next_wr_addr;
        1:
        rd_addr <= (PACK > 1 && int'(next_wr_addr ^ 1) < DEPTH) ? next_wr_addr ^ 1 :
            ADDR_WIDTH'($urandom_range(
            DEPTH - 1
        ));
        default: rd_addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
      endcase
    end

    // a read that meets a write to its address returns the old word
    always @(posedge clk) begin
      while (pending.size() != 0 && pending[0].due == cycle) begin
        if (pending[0].known && rd_data !== WIDTH'(pending[0].value)) begin
          $error("1r1w case %0d: read %h, expected %h", c, rd_data, WIDTH'(pending[0].value));
          errors++;
        end
        void'(pending.pop_front());
      end
      if (rd_en) begin
        pending.push_back('{cycle + LATENCY, model.exists(int'(rd_addr)),
                          model.exists(int'(rd_addr)) ? 2048'(model[int'(rd_addr)]) : '0});
        if (wr_en && wr_addr == rd_addr && model.exists(int'(rd_addr))) collisions++;
        if (wr_en && wr_addr == (rd_addr ^ 1) && model.exists(int'(rd_addr))) neighbours++;
      end
      if (wr_en) model[int'(wr_addr)] = wr_data;
    end

    always @(check_counts) begin
      if (collisions < 100) begin
        $error("1r1w case %0d: only %0d same-address reads checked", c, collisions);
        errors++;
      end
      if (PACK > 1 && neighbours < 100) begin
        $error("1r1w case %0d: only %0d same-word reads checked", c, neighbours);
        errors++;
      end
    end
  end

  // macro choice for the arrays of the design
  task automatic check_choice(input string name, input int macro_depth, input int macro_width,
                              input int expected_depth, input int expected_width);
    if (macro_depth != expected_depth || macro_width != expected_width) begin
      $error("%s maps onto %0dx%0d macros, expected %0dx%0d", name, macro_depth, macro_width,
             expected_depth, expected_width);
      errors++;
    end
  endtask

  // macro, packing and macro count of the decoder slice's and spine's 1R1W arrays
  task automatic check_tiling(input string name, input int width, input int depth,
                              input int expected_macro, input int expected_pack,
                              input int expected_tiles);
    int macro;
    int pack;
    int count;
    macro = rf_macro(width, depth);
    pack  = rf_pack(width, depth, RF_WIDTH[macro], RF_DEPTH[macro]);
    count = rf_tiles(width, depth, RF_WIDTH[macro], RF_DEPTH[macro]);
    if (macro != expected_macro || pack != expected_pack || count != expected_tiles) begin
      $error(
          "%s maps onto %0d macros %0dx%0d with %0d entries a word, expected %0d %0dx%0d with %0d",
          name, count, RF_DEPTH[macro], RF_WIDTH[macro], pack, expected_tiles,
          RF_DEPTH[expected_macro], RF_WIDTH[expected_macro], expected_pack);
      errors++;
    end
  endtask

  initial begin
    check_tiling("slice signs 640x32", 32, 640, 0, 2, 3);
    check_tiling("slice posterior 160x256", 256, 160, 0, 1, 8);
    check_tiling("slice check state 16x544", 544, 16, 2, 1, 12);
    check_tiling("slice q fifo 80x300", 300, 80, 0, 1, 5);
    check_tiling("schedule copies 1280x21", 21, 1280, 0, 2, 5);
    check_choice("soft buffer bank 2560x256", SP_DEPTH[sp_macro(256, 2560)], SP_WIDTH[sp_macro(
                 256, 2560)], 256, 256);
    check_choice("code columns 1280x144", SP_DEPTH[sp_macro(144, 1280)], SP_WIDTH[sp_macro(144, 1280
                 )], 256, 32);
    check_choice("posterior 160x2048", RF_DEPTH[rf_macro(2048, 160)], RF_WIDTH[rf_macro(2048, 160)],
                 128, 64);
    check_choice("signs 640x256", RF_DEPTH[rf_macro(256, 640)], RF_WIDTH[rf_macro(256, 640)], 128,
                 64);
    check_choice("q fifo 96x2048", RF_DEPTH[rf_macro(2048, 96)], RF_WIDTH[rf_macro(2048, 96)], 128,
                 64);
    check_choice("check state 16x46", RF_DEPTH[rf_macro(46, 16)], RF_WIDTH[rf_macro(46, 16)], 32,
                 46);

    wait (cycle == CYCLES);
    ->check_counts;
    #1;

    if (errors == 0) $display("PASS tb_ks_ram");
    else $display("FAIL tb_ks_ram %0d errors", errors);
    $finish;
  end

endmodule
