module ks_dispatcher
  import ks_pkg::*;
#(
    parameter  int NUM_CORES  = 4,
    parameter  int NUM_SLOTS  = 16,
    localparam int NUM_PARAMS = NUM_CODES * NUM_VERSIONS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_job_valid,
    output logic                       o_job_ready,
    input  decode_job_t                i_job,
    input  code_params_t               i_params         [NUM_PARAMS],
    output logic                       o_load_valid,
    input  logic                       i_load_ready,
    output load_cmd_t                  o_load,
    input  logic                       i_load_end_valid,
    input  core_t                      i_load_end_core,
    input  logic                       i_load_end_buffer,
    output logic                       o_sch_en,
    output code_id_t                   o_sch_code,
    output version_t                   o_sch_version,
    output logic          [CIRC_W-1:0] o_sch_index,
    input  logic                       i_sch_valid,
    input  sched_entry_t               i_sch_entry,
    output logic                       o_sched_wr_valid,
    output core_t                      o_sched_wr_core,
    output logic                       o_sched_wr_buffer,
    output logic          [CIRC_W-1:0] o_sched_wr_addr,
    output sched_entry_t               o_sched_wr_entry,
    output logic                       o_start_valid    [ NUM_CORES],
    input  logic                       i_start_ready    [ NUM_CORES],
    output decode_start_t              o_start          [ NUM_CORES],
    output decode_job_t                o_buffer_job     [ NUM_CORES][2],
    input  logic                       i_release_valid,
    input  core_t                      i_release_core,
    input  logic                       i_release_buffer
);

  localparam int CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int TASKS = 2 * NUM_CORES;

  typedef struct packed {
    core_t           core;
    logic            buffer;
    code_id_t        code;
    version_t        version;
    logic [CIRC_W:0] count;
  } copy_task_t;

  // ready queue
  logic                                      queue_valid;
  logic                                      queue_pop;
  decode_job_t                               queue_head;

  // core buffers
  buffer_state_e                             state                    [NUM_CORES] [2];
  logic                                      loaded                   [NUM_CORES] [2];
  logic          [            NUM_CORES-1:0] free_cores;
  logic          [            NUM_CORES-1:0] idle_cores;
  logic          [            NUM_CORES-1:0] grant;
  logic          [         CORE_INDEX_W-1:0] grant_index;
  logic                                      grant_valid;
  core_t                                     assign_core;
  logic                                      assign_buffer;
  logic                                      assign_fire;
  code_params_t                              assign_params;
  logic                                      start_buffer             [NUM_CORES];
  logic                                      start_fire               [NUM_CORES];

  // load command
  logic                                      load_valid_r;
  load_cmd_t                                 load_r;

  // schedule copy
  logic                                      task_push_ready;
  logic                                      task_valid;
  logic                                      task_pop;
  copy_task_t                                task_head;
  copy_task_t                                task_r;
  logic                                      copy_active_r;
  logic          [                 CIRC_W:0] issue_index_r;
  logic          [                 CIRC_W:0] return_index_r;
  logic                                      issuing;
  logic                                      last_return;
  logic                                      sched_wr_valid_r;
  core_t                                     sched_wr_core_r;
  logic                                      sched_wr_buffer_r;
  logic          [               CIRC_W-1:0] sched_wr_addr_r;
  sched_entry_t                              sched_wr_entry_r;



  logic          [$clog2(NUM_SLOTS + 1)-1:0] ready_queue_count_unused;
  logic                                      ready_queue_full_unused;
  logic                                      ready_queue_empty_unused;

  ks_fifo #(
      .WIDTH($bits(decode_job_t)),
      .DEPTH(NUM_SLOTS)
  ) ready_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_job_valid),
      .o_push_ready(o_job_ready),
      .i_push_data (i_job),
      .o_pop_valid (queue_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_head),
      .o_count     (ready_queue_count_unused),
      .o_full      (ready_queue_full_unused),
      .o_empty     (ready_queue_empty_unused)
  );

  // assignment, idle cores first
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      free_cores[c] = state[c][0] == BUFFER_FREE || state[c][1] == BUFFER_FREE;
      idle_cores[c] = state[c][0] == BUFFER_FREE && state[c][1] == BUFFER_FREE;
    end
  end

  ks_rr_arb #(
      .N(NUM_CORES)
  ) core_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (idle_cores != '0 ? idle_cores : free_cores),
      .i_advance    (assign_fire),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_grant_valid(grant_valid)
  );

  assign assign_core = core_t'(grant_index);
  assign assign_buffer = state[grant_index][0] != BUFFER_FREE;
  assign assign_fire = queue_valid && grant_valid && !load_valid_r && task_push_ready;
  assign queue_pop = assign_fire;
  assign assign_params = i_params[{queue_head.code, queue_head.version}];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_cores
    logic first_r;

    for (genvar b = 0; b < 2; b++) begin : g_buffers
      localparam logic BUFFER = b != 0;

      buffer_state_e state_r;
      decode_job_t job_r;
      logic loaded_r;
      logic copied_r;
      logic assigned;
      logic load_ended;
      logic copy_ended;
      logic released;

      assign assigned = assign_fire && grant[c] && assign_buffer == BUFFER;
      assign load_ended = i_load_end_valid && i_load_end_core == core_t'(c)
          && i_load_end_buffer == BUFFER;
      assign copy_ended = last_return && task_r.core == core_t'(c) && task_r.buffer == BUFFER;
      assign released = i_release_valid && i_release_core == core_t'(c)
          && i_release_buffer == BUFFER;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          state_r  <= BUFFER_FREE;
          loaded_r <= 1'b0;
          copied_r <= 1'b0;
        end else begin
          case (state_r)
            BUFFER_FREE: begin
              if (assigned) state_r <= BUFFER_LOADING;
              loaded_r <= 1'b0;
              copied_r <= 1'b0;
            end
            BUFFER_LOADING: begin
              if (load_ended) loaded_r <= 1'b1;
              if (copy_ended) copied_r <= 1'b1;
              if (loaded_r && copied_r) state_r <= BUFFER_LOADED;
            end
            BUFFER_LOADED:
            if (start_fire[c] && start_buffer[c] == BUFFER) state_r <= BUFFER_DECODING;
            // decoding lasts until the writeback releases the buffer, since the done handshake
            // passes between the core and the writeback only
            BUFFER_DECODING: if (released) state_r <= BUFFER_FREE;
            default: state_r <= BUFFER_FREE;
          endcase
        end
      end

      always_ff @(posedge i_clk) begin
        if (assigned) job_r <= queue_head;
      end

      assign state[c][b] = state_r;
      assign loaded[c][b] = loaded_r;
      assign o_buffer_job[c][b] = job_r;
    end

    // start order follows assignment order, the buffer still held being the older one
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) first_r <= 1'b0;
      else if (assign_fire && grant[c])
        first_r <= state[c][!assign_buffer] == BUFFER_FREE ? assign_buffer : !assign_buffer;
    end

    always_comb begin
      if (state[c][0] == BUFFER_LOADED && state[c][1] == BUFFER_LOADED) start_buffer[c] = first_r;
      else start_buffer[c] = state[c][1] == BUFFER_LOADED;
    end

    assign o_start_valid[c] = (state[c][0] == BUFFER_LOADED || state[c][1] == BUFFER_LOADED)
        && i_rst_n;
    always_comb begin
      o_start[c] = '{
          buffer: start_buffer[c],
          budget: o_buffer_job[c][start_buffer[c]].budget,
          params:
          i_params[
          {o_buffer_job[c][start_buffer[c]].code, o_buffer_job[c][start_buffer[c]].version}
          ]
      };
    end

    assign start_fire[c] = o_start_valid[c] && i_start_ready[c];
  end

  // mapper load command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_valid_r <= 1'b0;
    else if (assign_fire) load_valid_r <= 1'b1;
    else if (i_load_ready) load_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (assign_fire) begin
      load_r.slot     <= queue_head.slot;
      load_r.core     <= assign_core;
      load_r.buffer   <= assign_buffer;
      load_r.params   <= assign_params;
      load_r.weight_a <= queue_head.weight_a;
      load_r.weight_b <= queue_head.weight_b;
      load_r.class_a  <= queue_head.class_a;
      load_r.class_b  <= queue_head.class_b;
    end
  end

  assign o_load_valid = load_valid_r && i_rst_n;
  assign o_load = load_r;

  // schedule copy, one entry a cycle alongside the load


  logic [$clog2(TASKS + 1)-1:0] copy_tasks_count_unused;
  logic copy_tasks_full_unused;
  logic copy_tasks_empty_unused;

  ks_fifo #(
      .WIDTH($bits(copy_task_t)),
      .DEPTH(TASKS)
  ) copy_tasks (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(assign_fire),
      .o_push_ready(task_push_ready),
      .i_push_data({
        assign_core, assign_buffer, queue_head.code, queue_head.version, assign_params.circulants
      }),
      .o_pop_valid(task_valid),
      .i_pop_ready(task_pop),
      .o_pop_data(task_head),
      .o_count(copy_tasks_count_unused),
      .o_full(copy_tasks_full_unused),
      .o_empty(copy_tasks_empty_unused)
  );

  assign task_pop = task_valid && !copy_active_r;
  assign issuing = copy_active_r && issue_index_r != task_r.count;
  assign last_return = copy_active_r && i_sch_valid && return_index_r == task_r.count - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_active_r <= 1'b0;
      issue_index_r <= '0;
      return_index_r <= '0;
      sched_wr_valid_r <= 1'b0;
    end else begin
      if (task_pop) begin
        copy_active_r  <= 1'b1;
        issue_index_r  <= '0;
        return_index_r <= '0;
      end else begin
        if (issuing) issue_index_r <= issue_index_r + 1'b1;
        if (i_sch_valid) return_index_r <= return_index_r + 1'b1;
        if (last_return) copy_active_r <= 1'b0;
      end
      sched_wr_valid_r <= copy_active_r && i_sch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (task_pop) task_r <= task_head;
    if (i_sch_valid) begin
      sched_wr_core_r   <= task_r.core;
      sched_wr_buffer_r <= task_r.buffer;
      sched_wr_addr_r   <= return_index_r[CIRC_W-1:0];
      sched_wr_entry_r  <= i_sch_entry;
    end
  end

  assign o_sch_en = issuing && i_rst_n;
  assign o_sch_code = task_r.code;
  assign o_sch_version = task_r.version;
  assign o_sch_index = issue_index_r[CIRC_W-1:0];
  assign o_sched_wr_valid = sched_wr_valid_r && i_rst_n;
  assign o_sched_wr_core = sched_wr_core_r;
  assign o_sched_wr_buffer = sched_wr_buffer_r;
  assign o_sched_wr_addr = sched_wr_addr_r;
  assign o_sched_wr_entry = sched_wr_entry_r;

`ifndef SYNTHESIS
  a_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> o_job_ready);
  a_load_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ));
  a_tasks_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) assign_fire |-> task_push_ready);
  a_schedule_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sch_valid |-> copy_active_r && return_index_r < issue_index_r);
  a_circulants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_active_r |-> task_r.count != '0 && task_r.count <= (CIRC_W + 1)'(unsigned'(CIRC_MAX)));
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_checks
    // the hold check keeps its own copy, since sampled-value functions inside a generate loop
    // are not kept apart per instance by every simulator
    logic hold_r;
    decode_start_t start_r;

    always_ff @(posedge i_clk) begin
      hold_r  <= o_start_valid[c] && !i_start_ready[c];
      start_r <= o_start[c];
    end

    a_start_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_r |-> o_start_valid[c] && o_start[c] == start_r);
    for (genvar b = 0; b < 2; b++) begin : g_buffer_checks
      localparam logic BUFFER = b != 0;

      a_load_end_while_loading :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_load_end_valid && i_load_end_core == core_t'(c) && i_load_end_buffer == BUFFER
          |-> state[c][b] == BUFFER_LOADING && !loaded[c][b]);
      a_release_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_release_valid && i_release_core == core_t'(c) && i_release_buffer == BUFFER
          |-> state[c][b] == BUFFER_DECODING);
    end
  end
`endif

endmodule
