module ks_code_check
  import ks_pkg::*;
  import ks_code_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // commit request with the version's parameter words
    input logic                     i_start,
    input logic [   SLOT_SEL_W-1:0] i_slot,
    input logic                     i_z256,
    input logic [          ROW_W:0] i_mb,
    input logic [        COL_W-1:0] i_nb,
    input logic [COUNT_FIELD_W-1:0] i_count,

    // reads of the maintenance copies, data two cycles after the request
    output logic                    o_rd_en,
    output logic                    o_rd_view,
    output logic [ WORD_ADDR_W-1:0] o_rd_addr,
    input  logic [ VIEW_WORD_W-1:0] i_view_word,
    input  logic [SCHED_WORD_W-1:0] i_sched_word,

    output logic       o_busy,
    output logic       o_done,
    output logic [3:0] o_result
);

  localparam int COUNT_W = CIRC_W + 1;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_VIEW,
    WALK_SCHEDULE,
    WALK_FINISH
  } walk_e;

  walk_e                             walk_r;
  logic          [   SLOT_SEL_W-1:0] slot_r;
  logic                              z256_r;
  logic          [          ROW_W:0] mb_r;
  logic          [        COL_W-1:0] nb_r;
  logic          [COUNT_FIELD_W-1:0] count_r;

  // issue side
  logic          [COUNT_FIELD_W-1:0] index_r;
  logic          [       LANE_W-1:0] lane_r;
  logic          [       WORD_W-1:0] word_r;
  logic                              issue;
  logic                              issue_last;
  logic          [              1:0] view_pipe_r;
  logic          [              1:0] sched_pipe_r;
  logic          [              1:0] last_pipe_r;
  logic          [       LANE_W-1:0] lane_pipe_r   [2];
  logic                              reads_pending;

  // entry under check
  column_entry_t                     view_entry;
  sched_entry_t                      sched_entry;
  logic                              view_check;
  logic                              sched_check;
  logic                              check_last;
  logic          [       LANE_W-1:0] check_lane;

  // running state of the checks
  logic          [      COUNT_W-1:0] degree_r;
  logic          [      COUNT_W-1:0] columns_r;
  logic          [      COUNT_W-1:0] layers_r;
  logic          [       MB_MAX-1:0] rows_used_r;
  row_t                              layer_row_r;
  logic                              bad_column_r;
  logic                              bad_layer_r;
  logic                              bad_shift_r;
  logic                              bad_range_r;
  logic                              bad_mb;
  logic                              bad_nb;
  logic                              bad_count;

  assign bad_mb = mb_r < (ROW_W + 1)'(2) || mb_r > (ROW_W + 1)'(MB_MAX);
  assign bad_nb = nb_r <= COL_W'(mb_r) || nb_r > COL_W'(NB_MAX);
  assign bad_count = count_r == '0 || count_r > COUNT_FIELD_W'(CIRC_MAX);

  // walk the column view, then the schedule, one entry a cycle
  assign issue = walk_r == WALK_VIEW || walk_r == WALK_SCHEDULE;
  assign issue_last = index_r == count_r - 1'b1;
  assign o_rd_en = issue;
  assign o_rd_view = walk_r == WALK_VIEW;
  assign o_rd_addr = {slot_r, word_r};
  assign reads_pending = view_pipe_r != '0 || sched_pipe_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r       <= WALK_IDLE;
      view_pipe_r  <= '0;
      sched_pipe_r <= '0;
    end else begin
      view_pipe_r  <= {view_pipe_r[0], walk_r == WALK_VIEW};
      sched_pipe_r <= {sched_pipe_r[0], walk_r == WALK_SCHEDULE};
      case (walk_r)
        WALK_IDLE: if (i_start) walk_r <= WALK_FINISH;
        WALK_VIEW: if (issue_last) walk_r <= WALK_SCHEDULE;
        WALK_SCHEDULE: if (issue_last) walk_r <= WALK_FINISH;
        WALK_FINISH: begin
          if (!reads_pending) walk_r <= WALK_IDLE;
        end
        default: walk_r <= WALK_IDLE;
      endcase
      if (walk_r == WALK_IDLE && i_start && i_mb >= (ROW_W + 1)'(2) &&
          i_mb <= (ROW_W + 1)'(MB_MAX) && i_nb > COL_W'(i_mb) && i_nb <= COL_W'(NB_MAX) &&
          i_count != '0 && i_count <= COUNT_FIELD_W'(CIRC_MAX)) begin
        walk_r <= WALK_VIEW;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_r == WALK_IDLE && i_start) begin
      slot_r  <= i_slot;
      z256_r  <= i_z256;
      mb_r    <= i_mb;
      nb_r    <= i_nb;
      count_r <= i_count;
    end
    if (walk_r == WALK_IDLE || (issue && issue_last)) begin
      index_r <= '0;
      lane_r  <= '0;
      word_r  <= '0;
    end else if (issue) begin
      index_r <= index_r + 1'b1;
      if (lane_r == LANE_W'(ENTRIES_PER_WORD - 1)) begin
        lane_r <= '0;
        word_r <= word_r + 1'b1;
      end else begin
        lane_r <= lane_r + 1'b1;
      end
    end
    last_pipe_r    <= {last_pipe_r[0], issue && issue_last};
    lane_pipe_r[0] <= lane_r;
    lane_pipe_r[1] <= lane_pipe_r[0];
  end

  // checks on the returned entry
  assign view_check  = view_pipe_r[1];
  assign sched_check = sched_pipe_r[1];
  assign check_last  = last_pipe_r[1];
  assign check_lane  = lane_pipe_r[1];
  assign view_entry  = view_lane(i_view_word, check_lane);
  assign sched_entry = sched_lane(i_sched_word, check_lane);

  always_ff @(posedge i_clk) begin
    if (walk_r == WALK_IDLE) begin
      degree_r     <= '0;
      columns_r    <= '0;
      layers_r     <= '0;
      rows_used_r  <= '0;
      bad_column_r <= 1'b0;
      bad_layer_r  <= 1'b0;
      bad_shift_r  <= 1'b0;
      bad_range_r  <= 1'b0;
    end else if (view_check) begin
      if (!z256_r && view_entry.shift[SHIFT_W-1]) bad_shift_r <= 1'b1;
      if ((ROW_W + 1)'(view_entry.row) >= mb_r || columns_r >= COUNT_W'(nb_r)) bad_range_r <= 1'b1;
      if (degree_r >= COUNT_W'(COL_DEG_MAX)) bad_column_r <= 1'b1;
      if (view_entry.last) begin
        degree_r  <= '0;
        columns_r <= columns_r + 1'b1;
      end else begin
        degree_r <= degree_r + 1'b1;
      end
      if (check_last) begin
        if (!view_entry.last || columns_r + 1'b1 != COUNT_W'(nb_r)) bad_column_r <= 1'b1;
        degree_r <= '0;
      end
    end else if (sched_check) begin
      if (!z256_r && sched_entry.shift[SHIFT_W-1]) bad_shift_r <= 1'b1;
      if ((ROW_W + 1)'(sched_entry.row) >= mb_r || sched_entry.column >= nb_r) bad_range_r <= 1'b1;
      if (degree_r == '0) begin
        layer_row_r <= sched_entry.row;
        rows_used_r[sched_entry.row] <= 1'b1;
        if (rows_used_r[sched_entry.row]) bad_layer_r <= 1'b1;
      end else if (sched_entry.row != layer_row_r) begin
        bad_layer_r <= 1'b1;
      end
      if (degree_r >= COUNT_W'(ROW_DEG_MAX)) bad_layer_r <= 1'b1;
      if (sched_entry.last) begin
        if (degree_r == '0) bad_layer_r <= 1'b1;
        degree_r <= '0;
        layers_r <= layers_r + 1'b1;
      end else begin
        degree_r <= degree_r + 1'b1;
      end
      if (check_last && (!sched_entry.last || layers_r + 1'b1 != COUNT_W'(mb_r))) begin
        bad_layer_r <= 1'b1;
      end
    end
  end

  // the lowest-numbered failure is reported
  always_comb begin
    if (bad_mb) o_result = COMMIT_MB;
    else if (bad_nb) o_result = COMMIT_NB;
    else if (bad_count) o_result = COMMIT_COUNT;
    else if (bad_column_r) o_result = COMMIT_COLUMN;
    else if (bad_layer_r) o_result = COMMIT_LAYER;
    else if (bad_shift_r) o_result = COMMIT_SHIFT;
    else if (bad_range_r) o_result = COMMIT_RANGE;
    else o_result = COMMIT_OK;
  end

  assign o_busy = walk_r != WALK_IDLE;
  assign o_done = walk_r == WALK_FINISH && !reads_pending;

`ifndef SYNTHESIS
  a_walk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $rose(
      o_busy
  ) |-> ##[1:2*CIRC_MAX+8] o_done);
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
