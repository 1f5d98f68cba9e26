module ks_cal_count
  import ks_pkg::*;
  import ks_mapper_pkg::*;
  import ks_cal_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_z256,
    input  logic                   i_column_valid,
    input  column_t                i_column,
    input  logic       [LANES-1:0] i_decoded,
    output logic                   o_rd_valid,
    output column_t                o_rd_column,
    input  logic                   i_rd_data_valid,
    input  logic       [LANES-1:0] i_rd_data      [REPLICAS][PLANES],
    output frame_row_t             o_counts       [REPLICAS],
    output logic                   o_busy
);

  // The shared read bus is registered at the port, so a decoded column waits one cycle more
  // than the read latency.
  localparam int DELAY = SOFT_READ_LATENCY + 1;

  // port register of the read bus
  logic                            rd_valid_r;
  logic       [         LANES-1:0] rd_data_r      [REPLICAS] [PLANES];

  // decoded columns wait for their soft reads
  logic                            delay_valid_r  [   DELAY];
  logic       [         LANES-1:0] delay_data_r   [   DELAY];
  logic                            z256_r;
  logic       [         LANES-1:0] lane_used;

  // popcount pipeline
  logic                            group_valid_r;
  logic       [ GROUP_COUNT_W-1:0] group_count_r  [REPLICAS] [  BINS] [GROUPS];
  logic                            column_valid_r;
  logic       [COLUMN_COUNT_W-1:0] column_count_r [REPLICAS] [  BINS];
  frame_row_t                      counts_r       [REPLICAS];

  assign o_rd_valid  = i_column_valid && i_rst_n;
  assign o_rd_column = i_column;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= 1'b0;
    else rd_valid_r <= i_rd_data_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_data_valid) rd_data_r <= i_rd_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) delay_valid_r[stage] <= 1'b0;
    end else begin
      delay_valid_r[0] <= i_column_valid;
      for (int stage = 1; stage < DELAY; stage++) delay_valid_r[stage] <= delay_valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    delay_data_r[0] <= i_decoded;
    for (int stage = 1; stage < DELAY; stage++) delay_data_r[stage] <= delay_data_r[stage-1];
    if (i_start) z256_r <= i_z256;
  end

  assign lane_used = z256_r ? '1 : {{(LANES / 2) {1'b0}}, {(LANES / 2) {1'b1}}};

  // Each bin matches its lanes with whole-column masks, and each group of 32 lanes is counted on
  // its own, so the adder tree is split over two stages.
  for (genvar r = 0; r < REPLICAS; r++) begin : g_replica
    for (genvar bin = 0; bin < BINS; bin++) begin : g_bin
      localparam logic [PATTERN_W-1:0] PATTERN = PATTERN_W'(bin / 2);
      localparam logic BIT = (bin % 2) != 0;

      logic [LANES-1:0] hits;

      assign hits = lane_used & (BIT ? delay_data_r[DELAY-1] : ~delay_data_r[DELAY-1]) &
          (PATTERN[2] ? rd_data_r[r][2] : ~rd_data_r[r][2]) &
          (PATTERN[1] ? rd_data_r[r][1] : ~rd_data_r[r][1]) &
          (PATTERN[0] ? rd_data_r[r][0] : ~rd_data_r[r][0]);

      always_ff @(posedge i_clk) begin
        if (rd_valid_r) begin
          for (int group = 0; group < GROUPS; group++) begin
            group_count_r[r][bin][group] <=
                GROUP_COUNT_W'($countones(hits[group*GROUP_LANES+:GROUP_LANES]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_valid_r) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int bin = 0; bin < BINS; bin++) begin
          logic [COLUMN_COUNT_W-1:0] sum;
          sum = '0;
          for (int group = 0; group < GROUPS; group++)
          sum = sum + COLUMN_COUNT_W'(group_count_r[r][bin][group]);
          column_count_r[r][bin] <= sum;
        end
      end
    end
  end

  // frame counts, held apart until the CRC is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r  <= 1'b0;
      column_valid_r <= 1'b0;
    end else begin
      group_valid_r  <= rd_valid_r;
      column_valid_r <= group_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int r = 0; r < REPLICAS; r++) counts_r[r] <= '0;
    end else if (column_valid_r) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int bin = 0; bin < BINS; bin++) begin
          counts_r[r][bin] <= counts_r[r][bin] + FRAME_COUNT_W'(column_count_r[r][bin]);
        end
      end
    end
  end

  assign o_counts = counts_r;
  always_comb begin
    o_busy = group_valid_r || column_valid_r;
    for (int stage = 0; stage < DELAY; stage++) o_busy = o_busy || delay_valid_r[stage];
  end

`ifndef SYNTHESIS
  a_read_returns_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_data_valid == delay_valid_r[DELAY-2] && rd_valid_r == delay_valid_r[DELAY-1]);
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_idle_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !o_busy);
`endif

endmodule
