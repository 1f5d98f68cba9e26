module ks_mapper_formal
  import ks_pkg::*;
  import ks_mapper_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_load_valid,
    input load_cmd_t  i_load,
    input logic       i_load_rd_ready,
    input logic       i_load_rd_data_valid,
    input logic       i_cal_lock_req,
    input logic       i_cal_wr_valid,
    input class_t     i_cal_wr_class,
    input llr_table_t i_cal_wr_table,
    input logic       i_cal_swap_valid,
    input csr_req_t   i_csr_req
);

  // reset in the first cycle, free afterwards
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  logic                       load_ready;
  logic                       load_rd_valid;
  slot_t                      load_rd_slot;
  column_t                    load_rd_column;
  logic     [      LANES-1:0] rd_data         [REPLICAS][PLANES];
  logic                       core_wr_valid;
  core_t                      core_wr_core;
  logic                       core_wr_buffer;
  column_t                    core_wr_column;
  logic     [LANES*LLR_W-1:0] core_wr_llr;
  logic                       load_end_valid;
  slot_t                      load_end_slot;
  core_t                      load_end_core;
  logic                       load_end_buffer;
  logic                       cal_lock_grant;
  csr_rsp_t                   csr_rsp;

  // no property reads the soft data, so the lanes see zeros
  for (genvar r = 0; r < REPLICAS; r++) begin : g_replica
    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      assign rd_data[r][p] = '0;
    end
  end

  ks_mapper mapper (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_load_valid        (i_load_valid),
      .o_load_ready        (load_ready),
      .i_load              (i_load),
      .o_load_rd_valid     (load_rd_valid),
      .i_load_rd_ready     (i_load_rd_ready),
      .o_load_rd_slot      (load_rd_slot),
      .o_load_rd_column    (load_rd_column),
      .i_load_rd_data_valid(i_load_rd_data_valid),
      .i_rd_data           (rd_data),
      .o_core_wr_valid     (core_wr_valid),
      .o_core_wr_core      (core_wr_core),
      .o_core_wr_buffer    (core_wr_buffer),
      .o_core_wr_column    (core_wr_column),
      .o_core_wr_llr       (core_wr_llr),
      .o_load_end_valid    (load_end_valid),
      .o_load_end_slot     (load_end_slot),
      .o_load_end_core     (load_end_core),
      .o_load_end_buffer   (load_end_buffer),
      .i_cal_lock_req      (i_cal_lock_req),
      .o_cal_lock_grant    (cal_lock_grant),
      .i_cal_wr_valid      (i_cal_wr_valid),
      .i_cal_wr_class      (i_cal_wr_class),
      .i_cal_wr_table      (i_cal_wr_table),
      .i_cal_swap_valid    (i_cal_swap_valid),
      .i_csr_req           (i_csr_req),
      .o_csr_rsp           (csr_rsp)
  );

  ks_mapper_props props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .load_fire     (i_load_valid && load_ready),
      .load_slot     (i_load.slot),
      .load_nb       (i_load.params.nb),
      .rd_valid      (load_rd_valid),
      .rd_ready      (i_load_rd_ready),
      .rd_slot       (load_rd_slot),
      .rd_answer     (i_load_rd_data_valid),
      .load_end_valid(load_end_valid),
      .load_end_slot (load_end_slot)
  );

  // The mapper's load states in the order of its enum, since the proof's reader cannot reach an
  // enum constant by a hierarchical name.
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] READ = 2'd1;
  localparam logic [1:0] DRAIN = 2'd2;

  // Proof helpers: every read taken is counted once, as unanswered, in the two lane stages or as
  // a column written, and the load's columns are read and written in order.
  int accounted;
  int columns;

  assign accounted = int'(mapper.write_column_r) + int'(props.unanswered_r) +
      int'(mapper.lanes.planes_valid_r) + int'(mapper.lanes.llr_valid_r);
  assign columns = int'(mapper.command_r.params.nb);

  always_comb begin
    if (i_rst_n && !first_r) begin
      h_unanswered : assert (mapper.outstanding_r == props.unanswered_r);
      h_running : assert (props.running_r == (mapper.state_r != IDLE || mapper.load_end_r));
      h_slot : assert (!props.running_r || props.running_slot_r == mapper.command_r.slot);
      h_idle :
      assert (mapper.state_r != IDLE || (props.unanswered_r == '0 &&
          !mapper.lanes.planes_valid_r && !mapper.lanes.llr_valid_r));
      h_columns : assert (mapper.state_r == IDLE || (columns > 1 && columns <= NB_MAX));
      h_read_order :
      assert (mapper.state_r != READ || (accounted == int'(mapper.read_column_r) &&
          int'(mapper.read_column_r) < columns));
      h_drain_order :
      assert (mapper.state_r != DRAIN || (accounted == columns &&
          int'(mapper.read_column_r) == columns && int'(mapper.write_column_r) < columns));
    end
  end

  // reachability
  always_comb begin
    if (i_rst_n) begin
      c_load_end : cover (load_end_valid);
      c_end_and_load : cover (load_end_valid && i_load_valid && load_ready);
      c_waiting_answers : cover (mapper.state_r == DRAIN && props.unanswered_r > 2);
    end
  end

endmodule
