module ks_popcount #(
    parameter  int WIDTH       = 64,
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] i_bits,
    output logic [COUNT_WIDTH-1:0] o_count
);

  // balanced adder tree over the bits padded to a power of two
  localparam int LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int LEAVES = 1 << LEVELS;

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;

    logic [COUNT_WIDTH-1:0] sums[NODES];

    for (genvar n = 0; n < NODES; n++) begin : g_node
      if (level == 0 && n < WIDTH) begin : g_bit
        assign sums[n] = COUNT_WIDTH'(i_bits[n]);
      end else if (level == 0) begin : g_pad
        assign sums[n] = '0;
      end else begin : g_sum
        assign sums[n] = g_level[level-1].sums[2*n] + g_level[level-1].sums[2*n+1];
      end
    end
  end

  assign o_count = g_level[LEVELS].sums[0];

endmodule
