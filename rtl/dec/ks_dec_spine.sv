module ks_dec_spine
  import ks_pkg::*;
  import ks_dec_pkg::*;
#(
    parameter  int Q_DEPTH   = 80,
    localparam int POINTER_W = $clog2(Q_DEPTH)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_load_valid,
    input  logic                          i_load_buffer,
    input  column_t                       i_load_column,
    input  logic                          i_sched_valid,
    input  logic                          i_sched_buffer,
    input  logic          [   CIRC_W-1:0] i_sched_addr,
    input  sched_entry_t                  i_sched_entry,
    input  logic                          i_start_valid,
    output logic                          o_start_ready,
    input  decode_start_t                 i_start,
    output logic                          o_done_valid,
    input  logic                          i_done_ready,
    output decode_done_t                  o_done,
    input  logic                          i_unload_valid,
    input  logic                          i_unload_buffer,
    input  column_t                       i_unload_column,
    output logic                          o_unload_valid,
    output logic          [    LANES-1:0] o_unload_data,
    input  logic                          i_release_valid,
    input  logic                          i_release_buffer,
    output logic                          o_flush,
    output logic                          o_current,
    output logic                          o_issue_valid,
    output forward_e                      o_issue_forward,
    output column_t                       o_issue_column,
    input  post_vec_t                     i_source,
    output post_vec_t                     o_aligned,
    output logic                          o_read_valid,
    output logic                          o_read_first,
    output edge_addr_t                    o_read_address,
    output row_t                          o_read_row,
    output logic                          o_old_first,
    output index_t                        o_old_position,
    output logic                          o_old_zero,
    output logic                          o_min_valid,
    output logic                          o_min_first,
    output logic                          o_min_last,
    output index_t                        o_min_position,
    output logic                          o_write_valid,
    output edge_addr_t                    o_write_address,
    output row_t                          o_write_row,
    output logic          [POINTER_W-1:0] o_push_pointer,
    output logic                          o_pop,
    output logic          [POINTER_W-1:0] o_pop_pointer,
    input  logic          [   SLICES-1:0] i_parity,
    input  logic          [   SLICES-1:0] i_flip,
    output logic          [   SLICES-1:0] o_commit_valid,
    output column_t                       o_commit_column,
    output logic                          o_unload_read_valid,
    output logic                          o_unload_read_buffer,
    output column_t                       o_unload_read_column,
    input  logic          [    LANES-1:0] i_unload_hard
);

  localparam int FIRST_STAGE = 2;
  localparam int LAST_STAGE = 8;
  localparam int COLUMN_ADDR_W = $clog2(NB_MAX);

  logic                     start_head;
  logic                     start_waiting;

  // buffer states
  buffer_state_e            state_r       [2];
  decode_start_t            params_r      [2];
  logic                     z256_of       [2];
  logic                     start_accept;
  logic                     begin_decode;
  logic                     finish;
  logic                     decoding_r;
  logic                     flush_r;
  logic                     start_pulse_r;
  logic                     current_r;
  logic                     z256_r;
  logic          [ ROW_W:0] mb_r;
  logic          [CIRC_W:0] count_r;
  iter_t                    budget_r;

  assign start_accept = i_start_valid && o_start_ready;

  for (genvar b = 0; b < 2; b++) begin : g_buffers
    logic filling;
    logic started;

    assign filling = (i_load_valid && i_load_buffer == (b != 0))
        || (i_sched_valid && i_sched_buffer == (b != 0));
    assign started = start_accept && i_start.buffer == (b != 0);
    assign z256_of[b] = params_r[b].params.z256;

    always_ff @(posedge i_clk) begin
      if (started) params_r[b] <= i_start;

      if (!i_rst_n) begin
        state_r[b] <= BUFFER_FREE;
      end else begin
        case (state_r[b])
          BUFFER_FREE: begin
            if (started) state_r[b] <= BUFFER_LOADED;
            else if (filling) state_r[b] <= BUFFER_LOADING;
          end
          BUFFER_LOADING: if (started) state_r[b] <= BUFFER_LOADED;
          BUFFER_LOADED: if (begin_decode && start_head == (b != 0)) state_r[b] <= BUFFER_DECODING;
          BUFFER_DECODING: if (finish && current_r == (b != 0)) state_r[b] <= BUFFER_DONE;
          BUFFER_DONE:
          if (i_release_valid && i_release_buffer == (b != 0)) state_r[b] <= BUFFER_FREE;
          default: state_r[b] <= BUFFER_FREE;
        endcase
      end
    end
  end

  // started buffers, decoded in start order
  logic [1:0] start_count_unused;
  logic       start_full_unused;
  logic       start_empty_unused;

  ks_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_start_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_start_valid),
      .o_push_ready(o_start_ready),
      .i_push_data (i_start.buffer),
      .o_pop_valid (start_waiting),
      .i_pop_ready (!decoding_r && !flush_r),
      .o_pop_data  (start_head),
      .o_count     (start_count_unused),
      .o_full      (start_full_unused),
      .o_empty     (start_empty_unused)
  );

  // one decode at a time, with a one-cycle flush after it
  assign begin_decode = !decoding_r && !flush_r && start_waiting;

  always_ff @(posedge i_clk) begin
    if (begin_decode) begin
      current_r <= start_head;
      z256_r <= params_r[start_head].params.z256;
      mb_r <= params_r[start_head].params.mb;
      count_r <= params_r[start_head].params.circulants;
      budget_r <= params_r[start_head].budget;
    end
    if (!i_rst_n) begin
      decoding_r <= 1'b0;
      flush_r <= 1'b0;
      start_pulse_r <= 1'b0;
    end else begin
      start_pulse_r <= begin_decode;
      flush_r <= finish;
      if (begin_decode) decoding_r <= 1'b1;
      else if (flush_r) decoding_r <= 1'b0;
    end
  end

  assign o_flush   = flush_r;
  assign o_current = current_r;

  // schedule copies and issue
  logic          run;
  logic          head_valid;
  sched_entry_t  head_entry;
  edge_addr_t    head_address;
  logic          head_wrap;
  degree_t       head_degree;
  column_t       stay_column;
  column_t       next_column;
  logic          pop_head;
  logic          commit_valid;
  column_t       commit_column;
  shift_t        commit_shift;
  layer_t        commit_layer;
  logic          issue_valid;
  edge_t         issue_edge;
  write_stages_t write_stages;

  assign run = decoding_r && !flush_r;

  ks_dec_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write_valid  (i_sched_valid),
      .i_write_buffer (i_sched_buffer),
      .i_write_address(i_sched_addr),
      .i_write_entry  (i_sched_entry),
      .i_clear_valid  (i_release_valid),
      .i_clear_buffer (i_release_buffer),
      .i_start        (start_pulse_r),
      .i_buffer       (current_r),
      .i_count        (count_r),
      .i_run          (run),
      .i_pop          (pop_head),
      .o_head_valid   (head_valid),
      .o_head_entry   (head_entry),
      .o_head_address (head_address),
      .o_head_wrap    (head_wrap),
      .o_head_degree  (head_degree),
      .o_stay_column  (stay_column),
      .o_next_column  (next_column)
  );

  ks_dec_issue u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start_pulse_r),
      .i_run         (run),
      .i_flush       (flush_r),
      .i_budget      (budget_r),
      .i_head_valid  (head_valid),
      .i_head_entry  (head_entry),
      .i_head_address(head_address),
      .i_head_wrap   (head_wrap),
      .i_head_degree (head_degree),
      .i_stay_column (stay_column),
      .i_next_column (next_column),
      .o_pop         (pop_head),
      .i_clear_valid (commit_valid),
      .i_clear_column(commit_column),
      .i_clear_layer (commit_layer),
      .i_write_stages(write_stages),
      .o_edge_valid  (issue_valid),
      .o_edge        (issue_edge)
  );

  assign o_issue_valid   = issue_valid;
  assign o_issue_forward = issue_edge.forward;
  assign o_issue_column  = issue_edge.column;

  // read pipeline control
  logic  stage_valid_r[FIRST_STAGE:LAST_STAGE];
  edge_t stage_edge_r [FIRST_STAGE:LAST_STAGE];

  always_ff @(posedge i_clk) begin
    stage_edge_r[FIRST_STAGE] <= issue_edge;
    for (int s = FIRST_STAGE + 1; s <= LAST_STAGE; s++) stage_edge_r[s] <= stage_edge_r[s-1];
    if (!i_rst_n || flush_r) begin
      for (int s = FIRST_STAGE; s <= LAST_STAGE; s++) stage_valid_r[s] <= 1'b0;
    end else begin
      stage_valid_r[FIRST_STAGE] <= issue_valid;
      for (int s = FIRST_STAGE + 1; s <= LAST_STAGE; s++) stage_valid_r[s] <= stage_valid_r[s-1];
    end
  end

  // lane-wide controls, registered again in every slice
  assign o_read_valid    = stage_valid_r[4];
  assign o_read_first    = stage_edge_r[4].first;
  assign o_read_address  = stage_edge_r[4].address;
  assign o_read_row      = stage_edge_r[4].row;
  assign o_old_first     = stage_valid_r[5] && stage_edge_r[5].first;
  assign o_old_position  = stage_edge_r[5].position;
  assign o_old_zero      = stage_edge_r[5].iteration == '0;
  assign o_min_valid     = stage_valid_r[7];
  assign o_min_first     = stage_edge_r[7].first;
  assign o_min_last      = stage_edge_r[7].last;
  assign o_min_position  = stage_edge_r[7].position;
  assign o_write_valid   = stage_valid_r[8];
  assign o_write_address = stage_edge_r[8].address;
  assign o_write_row     = stage_edge_r[8].row;

  // rotation state of each buffer, kept beside the slices' posterior RAMs
  logic    unload_read_valid;
  logic    unload_read_buffer;
  column_t unload_read_column;
  shift_t  read_rotation   [2];
  shift_t  written_rotation[2];
  logic    read_buffer_r;
  logic    unload_buffer_r;
  logic    ram_read;

  assign ram_read = issue_valid && issue_edge.forward == FORWARD_NONE;

  for (genvar b = 0; b < 2; b++) begin : g_rotation
    logic                       wr_en_r;
    logic   [COLUMN_ADDR_W-1:0] wr_addr_r;
    shift_t                     wr_rotation_r;
    logic                       load;
    logic                       commit;
    logic                       decode_read;
    logic                       unload_read;
    logic                       rd_en;
    logic   [COLUMN_ADDR_W-1:0] rd_addr;

    assign load = i_load_valid && i_load_buffer == (b != 0);
    assign commit = commit_valid && current_r == (b != 0);
    assign decode_read = ram_read && current_r == (b != 0);
    assign unload_read = unload_read_valid && unload_read_buffer == (b != 0);
    assign rd_en = decode_read || unload_read;
    assign rd_addr = column_in_range(decode_read ? issue_edge.column : unload_read_column);
    assign written_rotation[b] = wr_rotation_r;

    always_ff @(posedge i_clk) begin
      if (load) begin
        wr_addr_r <= COLUMN_ADDR_W'(i_load_column);
        wr_rotation_r <= '0;
      end else begin
        wr_addr_r <= COLUMN_ADDR_W'(commit_column);
        wr_rotation_r <= commit_shift;
      end
      if (!i_rst_n) wr_en_r <= 1'b0;
      else wr_en_r <= load || commit;
    end

    ks_ram_1r1w #(
        .WIDTH(SHIFT_W),
        .DEPTH(NB_MAX)
    ) u_rotation (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(wr_rotation_r),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(read_rotation[b])
    );

`ifndef SYNTHESIS
    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(decode_read && unload_read));
`endif
  end

  always_ff @(posedge i_clk) begin
    read_buffer_r   <= current_r;
    unload_buffer_r <= unload_read_buffer;
  end

  // rotation of the read source, chosen as the slices choose the posterior
  shift_t stage4_shift;
  shift_t stage5_shift;
  shift_t captured_shift_r;
  logic   direct_shift_r;
  logic   ram_shift_r;
  shift_t source_rotation;

  always_ff @(posedge i_clk) begin
    case (issue_edge.forward)
      FORWARD_W3: captured_shift_r <= stage4_shift;
      FORWARD_W4: captured_shift_r <= stage5_shift;
      FORWARD_W5: captured_shift_r <= commit_shift;
      FORWARD_W6: captured_shift_r <= written_rotation[current_r];
      default: ;
    endcase
    if (!i_rst_n || flush_r) begin
      direct_shift_r <= 1'b0;
      ram_shift_r <= 1'b1;
    end else begin
      direct_shift_r <= issue_valid && issue_edge.forward == FORWARD_W2;
      ram_shift_r <= !issue_valid || issue_edge.forward == FORWARD_NONE;
    end
  end

  always_comb begin
    if (ram_shift_r) source_rotation = read_rotation[read_buffer_r];
    else if (direct_shift_r) source_rotation = stage4_shift;
    else source_rotation = captured_shift_r;
  end

  // rotation from the stored alignment to this layer's shift
  shift_t amount;

  assign amount = (stage_edge_r[2].shift - source_rotation)
      & (z256_r ? shift_t'(LANES - 1) : shift_t'(HALF_LANES - 1));

  ks_dec_shifter u_shifter (
      .i_clk   (i_clk),
      .i_z256  (z256_r),
      .i_amount(amount),
      .i_data  (i_source),
      .o_data  (o_aligned)
  );

  // q fifo tags and pointers
  write_tag_t push_tag;
  write_tag_t pop_tag;
  logic       fifo_nonempty;
  logic       pop;
  logic       lookahead;

  assign push_tag = '{
          column: stage_edge_r[8].column,
          shift: stage_edge_r[8].shift,
          last: stage_edge_r[8].last,
          layer: stage_edge_r[8].layer,
          iteration: stage_edge_r[8].iteration,
          final_layer: stage_edge_r[8].final_layer
      };

  ks_dec_qfifo #(
      .DEPTH(Q_DEPTH)
  ) u_qfifo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush_r),
      .i_push        (stage_valid_r[8]),
      .i_push_tag    (push_tag),
      .o_push_pointer(o_push_pointer),
      .i_pop         (pop),
      .o_pop_pointer (o_pop_pointer),
      .o_nonempty    (fifo_nonempty),
      .o_pop_tag     (pop_tag)
  );

  assign o_pop = pop;
  assign lookahead = (stage_valid_r[6] && stage_edge_r[6].last)
      || (stage_valid_r[7] && stage_edge_r[7].last) || (stage_valid_r[8] && stage_edge_r[8].last);

  // write phase control and stop verdict
  logic  finish_converged;
  iter_t finish_iterations;

  ks_dec_write u_write (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush_r),
      .i_z256             (z256_r),
      .i_mb               (mb_r),
      .i_lookahead        (lookahead),
      .i_handoff_valid    (stage_valid_r[8] && stage_edge_r[8].last),
      .i_handoff_degree   (degree_t'(stage_edge_r[8].position) + 1'b1),
      .i_handoff_layer    (stage_edge_r[8].layer),
      .i_parity           (i_parity),
      .i_flip             (i_flip),
      .i_fifo_nonempty    (fifo_nonempty),
      .o_pop              (pop),
      .i_pop_tag          (pop_tag),
      .o_commit_valid     (commit_valid),
      .o_slice_commit     (o_commit_valid),
      .o_commit_column    (commit_column),
      .o_commit_shift     (commit_shift),
      .o_commit_layer     (commit_layer),
      .o_stages           (write_stages),
      .o_stage4_shift     (stage4_shift),
      .o_stage5_shift     (stage5_shift),
      .o_finish_valid     (finish),
      .o_finish_converged (finish_converged),
      .o_finish_iterations(finish_iterations)
  );

  assign o_commit_column = commit_column;

  // done reports, at most one per buffer
  decode_done_t       done_report;
  logic               done_push_ready;
  logic         [1:0] done_count_unused;
  logic               done_full_unused;
  logic               done_empty_unused;

  assign done_report = '{
          buffer: current_r,
          converged: finish_converged,
          iterations: finish_iterations
      };

  ks_fifo #(
      .WIDTH($bits(decode_done_t)),
      .DEPTH(2)
  ) u_done_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(finish),
      .o_push_ready(done_push_ready),
      .i_push_data(done_report),
      .o_pop_valid(o_done_valid),
      .i_pop_ready(i_done_ready),
      .o_pop_data(o_done),
      .o_count(done_count_unused),
      .o_full(done_full_unused),
      .o_empty(done_empty_unused)
  );

  // unload, with the hard decisions registered in the slices
  ks_dec_unload u_unload (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_unload_valid (i_unload_valid),
      .i_unload_buffer(i_unload_buffer),
      .i_unload_column(i_unload_column),
      .i_z256         (z256_of),
      .o_read_valid   (unload_read_valid),
      .o_read_buffer  (unload_read_buffer),
      .o_read_column  (unload_read_column),
      .i_hard         (i_unload_hard),
      .i_rotation     (read_rotation[unload_buffer_r]),
      .o_unload_valid (o_unload_valid),
      .o_unload_data  (o_unload_data)
  );

  assign o_unload_read_valid  = unload_read_valid;
  assign o_unload_read_buffer = unload_read_buffer;
  assign o_unload_read_column = unload_read_column;

`ifndef SYNTHESIS
  function automatic logic fillable(buffer_state_e state);
    return state == BUFFER_FREE || state == BUFFER_LOADING;
  endfunction

  a_load_to_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_valid |-> fillable(
      state_r[i_load_buffer]
  ));

  a_schedule_to_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched_valid |-> fillable(
      state_r[i_sched_buffer]
  ));

  a_start_of_free_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_accept |-> fillable(
      state_r[i_start.buffer]
  ));

  a_start_params :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_accept |-> i_start.budget != '0 && i_start.params.mb >= 2
      && i_start.params.mb <= MB_MAX[ROW_W:0]
      && i_start.params.circulants <= CIRC_MAX[CIRC_W:0]
      && i_start.params.circulants >= (CIRC_W + 1)'(2 * i_start.params.mb));

  a_unload_done_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unload_valid |-> state_r[i_unload_buffer] == BUFFER_DONE);

  a_release_done_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> state_r[i_release_buffer] == BUFFER_DONE);

  a_begin_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      begin_decode |-> state_r[start_head] == BUFFER_LOADED);

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> done_push_ready);

  a_finish_while_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish |-> decoding_r && state_r[current_r] == BUFFER_DECODING);

  a_ports_on_two_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read && unload_read_valid |-> current_r != unload_read_buffer);

  a_columns_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load_valid |-> i_load_column < column_t'(NB_MAX))
      and (ram_read |-> issue_edge.column < column_t'(NB_MAX))
      and (unload_read_valid |-> unload_read_column < column_t'(NB_MAX)));

  // A forwarded read must take the column and the rotation that the RAM receives when the write
  // commits, whether the commit comes after the forward or before it. A flush in between squashes
  // both. Each slice checks the posteriors of the same writes.
  logic     forwarded;
  forward_e forwarded_from;
  column_t  forwarded_column;

  assign forwarded = stage_valid_r[2] && stage_edge_r[2].forward != FORWARD_NONE;
  assign forwarded_from = stage_edge_r[2].forward;
  assign forwarded_column = stage_edge_r[2].column;

  a_forward_w2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && $past(
      forwarded && forwarded_from == FORWARD_W2 && !flush_r, 2
  ) && !$past(
      flush_r
  ) && !flush_r |-> commit_valid && commit_column == $past(
      forwarded_column, 2
  ) && commit_shift == $past(
      source_rotation, 2
  ));

  a_forward_w3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      forwarded && forwarded_from == FORWARD_W3 && !flush_r
  ) && !flush_r |-> commit_valid && commit_column == $past(
      forwarded_column
  ) && commit_shift == $past(
      source_rotation
  ));

  a_forward_w4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r)
      forwarded && forwarded_from == FORWARD_W4 |-> commit_valid
      && commit_column == forwarded_column && commit_shift == source_rotation);

  a_forward_w5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r)
      forwarded && forwarded_from == FORWARD_W5 |-> $past(
      commit_valid
  ) && $past(
      commit_column
  ) == forwarded_column && $past(
      commit_shift
  ) == source_rotation);

  a_forward_w6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r)
      forwarded && forwarded_from == FORWARD_W6 |-> $past(
      commit_valid, 2
  ) && $past(
      commit_column, 2
  ) == forwarded_column && $past(
      commit_shift, 2
  ) == source_rotation);

  a_one_rotation_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_shift_r && ram_shift_r));
`endif

endmodule
