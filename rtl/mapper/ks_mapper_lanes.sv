module ks_mapper_lanes
  import ks_pkg::*;
  import ks_mapper_pkg::*;
#(
    parameter int TABLE_COPIES = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic       [       LANES-1:0] i_planes [    REPLICAS][PLANES],
    input  llr_table_t                    i_table_a[TABLE_COPIES],
    input  llr_table_t                    i_table_b[TABLE_COPIES],
    input  logic       [TABLE_COPIES-1:0] i_use_a,
    input  logic       [TABLE_COPIES-1:0] i_use_b,
    output logic                          o_valid,
    output logic       [ LANES*LLR_W-1:0] o_llr
);

  localparam int LANES_PER_COPY = LANES / TABLE_COPIES;
  localparam int SUM_W = ENTRY_W + 1;
  localparam logic signed [SUM_W-1:0] LLR_LIMIT = SUM_W'(63);

  logic                   planes_valid_r;
  logic [      LANES-1:0] planes_r       [REPLICAS][PLANES];
  logic                   llr_valid_r;
  logic [LANES*LLR_W-1:0] llr_r;
  logic [LANES*LLR_W-1:0] llr_nxt;

  // input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) planes_valid_r <= 1'b0;
    else planes_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) planes_r <= i_planes;
  end

  // lookup and saturating merge
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PATTERN_W-1:0] pattern_a;
      logic [PATTERN_W-1:0] pattern_b;
      entry_t entry_a;
      entry_t entry_b;
      logic signed [SUM_W-1:0] sum;
      pattern_a = {planes_r[0][2][lane], planes_r[0][1][lane], planes_r[0][0][lane]};
      pattern_b = {planes_r[1][2][lane], planes_r[1][1][lane], planes_r[1][0][lane]};

      // mask an excluded replica after the lookup, since its buffer rows may never have been written
      entry_a = i_table_a[lane/LANES_PER_COPY][pattern_a] & {ENTRY_W{i_use_a[lane/LANES_PER_COPY]}};
      entry_b = i_table_b[lane/LANES_PER_COPY][pattern_b] & {ENTRY_W{i_use_b[lane/LANES_PER_COPY]}};
      sum = SUM_W'(entry_a) + SUM_W'(entry_b);
      if (sum > LLR_LIMIT) sum = LLR_LIMIT;
      else if (sum < -LLR_LIMIT) sum = -LLR_LIMIT;
      llr_nxt[lane*LLR_W+:LLR_W] = unsigned'(LLR_W'(sum));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) llr_valid_r <= 1'b0;
    else llr_valid_r <= planes_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (planes_valid_r) llr_r <= llr_nxt;
  end

  assign o_valid = llr_valid_r;
  assign o_llr   = llr_r;

endmodule
