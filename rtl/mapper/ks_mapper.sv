module ks_mapper
  import ks_pkg::*;
  import ks_mapper_pkg::*;
#(
    parameter int TABLE_COPIES = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_load_valid,
    output logic                         o_load_ready,
    input  load_cmd_t                    i_load,
    output logic                         o_load_rd_valid,
    input  logic                         i_load_rd_ready,
    output slot_t                        o_load_rd_slot,
    output column_t                      o_load_rd_column,
    input  logic                         i_load_rd_data_valid,
    input  logic       [      LANES-1:0] i_rd_data           [REPLICAS][PLANES],
    output logic                         o_core_wr_valid,
    output core_t                        o_core_wr_core,
    output logic                         o_core_wr_buffer,
    output column_t                      o_core_wr_column,
    output logic       [LANES*LLR_W-1:0] o_core_wr_llr,
    output logic                         o_load_end_valid,
    output slot_t                        o_load_end_slot,
    output core_t                        o_load_end_core,
    output logic                         o_load_end_buffer,
    input  logic                         i_cal_lock_req,
    output logic                         o_cal_lock_grant,
    input  logic                         i_cal_wr_valid,
    input  class_t                       i_cal_wr_class,
    input  llr_table_t                   i_cal_wr_table,
    input  logic                         i_cal_swap_valid,
    output logic                         o_swap_pending,
    input  csr_req_t                     i_csr_req,
    output csr_rsp_t                     o_csr_rsp
);

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_READ,
    LOAD_DRAIN
  } load_state_e;

  load_state_e state_r;
  load_state_e state_nxt;
  load_cmd_t command_r;
  llr_table_t table_a;
  llr_table_t table_b;
  llr_table_t selected_a_r;
  llr_table_t selected_b_r;
  llr_table_t weighted_a_r[TABLE_COPIES];
  llr_table_t weighted_b_r[TABLE_COPIES];
  logic swap_pending;

  column_t read_column_r;
  column_t write_column_r;
  column_t last_column;
  logic [COL_W:0] outstanding_r;
  logic read_fire;
  logic last_write;
  logic load_end_r;
  logic select_r;
  logic weigh_r;

  logic lanes_valid;
  logic [LANES*LLR_W-1:0] lanes_llr;

  ks_llr_tables tables (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_csr_req       (i_csr_req),
      .o_csr_rsp       (o_csr_rsp),
      .i_cal_lock_req  (i_cal_lock_req),
      .o_cal_lock_grant(o_cal_lock_grant),
      .i_cal_wr_valid  (i_cal_wr_valid),
      .i_cal_wr_class  (i_cal_wr_class),
      .i_cal_wr_table  (i_cal_wr_table),
      .i_cal_swap_valid(i_cal_swap_valid),
      .i_load_busy     (state_r != LOAD_IDLE),
      .o_swap_pending  (swap_pending),
      .i_class_a       (command_r.class_a),
      .i_class_b       (command_r.class_b),
      .o_table_a       (table_a),
      .o_table_b       (table_b)
  );

  // a pending swap goes first, so it lands between two loads
  assign o_load_ready = state_r == LOAD_IDLE && !swap_pending && i_rst_n;
  assign o_swap_pending = swap_pending;
  assign o_load_rd_valid = state_r == LOAD_READ && i_rst_n;
  assign o_load_rd_slot = command_r.slot;
  assign o_load_rd_column = read_column_r;
  assign read_fire = o_load_rd_valid && i_load_rd_ready;
  assign last_column = command_r.params.nb - 1'b1;
  assign last_write = lanes_valid && write_column_r == last_column;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LOAD_IDLE: if (i_load_valid && o_load_ready) state_nxt = LOAD_READ;
      LOAD_READ: if (read_fire && read_column_r == last_column) state_nxt = LOAD_DRAIN;
      LOAD_DRAIN: if (last_write) state_nxt = LOAD_IDLE;
      default: state_nxt = LOAD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LOAD_IDLE;
      read_column_r <= '0;
      write_column_r <= '0;
      outstanding_r <= '0;
      load_end_r <= 1'b0;
      select_r <= 1'b0;
      weigh_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      select_r <= i_load_valid && o_load_ready;
      weigh_r <= select_r;
      load_end_r <= state_r == LOAD_DRAIN && last_write;
      if (state_r == LOAD_IDLE) begin
        read_column_r  <= '0;
        write_column_r <= '0;
      end else begin
        if (read_fire) read_column_r <= read_column_r + 1'b1;
        if (lanes_valid) write_column_r <= write_column_r + 1'b1;
      end
      outstanding_r <= outstanding_r + (COL_W + 1)'(read_fire) - (COL_W + 1)'(i_load_rd_data_valid);
    end
  end

  // Tables of this load, weighted once and copied per lane group. Reads start in the cycle of
  // the table select, since their data returns after the tables are weighed.
  logic [TABLE_COPIES-1:0] use_a_r;
  logic [TABLE_COPIES-1:0] use_b_r;
  always_ff @(posedge i_clk) begin
    if (i_load_valid && o_load_ready) command_r <= i_load;
    if (select_r) begin
      selected_a_r <= table_a;
      selected_b_r <= table_b;
    end
    if (weigh_r) begin
      use_a_r <= {TABLE_COPIES{command_r.weight_a != WEIGHT_ZERO}};
      use_b_r <= {TABLE_COPIES{command_r.weight_b != WEIGHT_ZERO}};
      for (int copy = 0; copy < TABLE_COPIES; copy++) begin
        for (int p = 0; p < PATTERNS; p++) begin
          weighted_a_r[copy][p] <= weigh(selected_a_r[p], command_r.weight_a);
          weighted_b_r[copy][p] <= weigh(selected_b_r[p], command_r.weight_b);
        end
      end
    end
  end

  ks_mapper_lanes #(
      .TABLE_COPIES(TABLE_COPIES)
  ) lanes (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_load_rd_data_valid),
      .i_planes (i_rd_data),
      .i_table_a(weighted_a_r),
      .i_table_b(weighted_b_r),
      .i_use_a  (use_a_r),
      .i_use_b  (use_b_r),
      .o_valid  (lanes_valid),
      .o_llr    (lanes_llr)
  );

  assign o_core_wr_valid = lanes_valid && i_rst_n;
  assign o_core_wr_core = command_r.core;
  assign o_core_wr_buffer = command_r.buffer;
  assign o_core_wr_column = write_column_r;
  assign o_core_wr_llr = lanes_llr;
  assign o_load_end_valid = load_end_r && i_rst_n;
  assign o_load_end_slot = command_r.slot;
  assign o_load_end_core = command_r.core;
  assign o_load_end_buffer = command_r.buffer;

`ifndef SYNTHESIS
  a_read_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_rd_valid && !i_load_rd_ready |=> o_load_rd_valid && $stable(
      o_load_rd_column
  ));
  a_data_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_rd_data_valid |-> outstanding_r != '0);
  a_writes_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lanes_valid |-> state_r == LOAD_READ || state_r == LOAD_DRAIN);
  a_columns_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lanes_valid |-> write_column_r <= last_column);
  a_end_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_end_r |-> state_r == LOAD_IDLE);
  a_tables_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_rd_data_valid |-> !select_r && !weigh_r);
  a_nb_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != LOAD_IDLE |-> command_r.params.nb > 8'd1 && command_r.params.nb <= COL_W'(unsigned'(NB_MAX)));
`endif

endmodule
