module dispatcher_bench
  import ks_pkg::*;
#(
    parameter int NUM_CORES = 4,
    parameter int NUM_SLOTS = 16,
    parameter int SCHEDULE_LATENCY = 1,
    parameter int JOBS = 300,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int NUM_PARAMS = NUM_CODES * NUM_VERSIONS;

  typedef struct {
    decode_job_t job;
    int          id;
  } tracked_t;

  typedef struct {
    bit          busy;
    bit          loaded;
    bit          started;
    bit          finished;
    int          copied;
    int          assigned_at;
    decode_job_t job;
    bit          written[CIRC_MAX];
  } buffer_model_t;

  logic rst_n = 1'b0;
  int cycle = 0;

  // dut ports
  logic job_valid;
  logic job_ready;
  decode_job_t job;
  code_params_t params[NUM_PARAMS];
  logic load_valid;
  logic load_ready;
  load_cmd_t load;
  logic load_end_valid;
  core_t load_end_core;
  logic load_end_buffer;
  logic sch_en;
  code_id_t sch_code;
  version_t sch_version;
  logic [CIRC_W-1:0] sch_index;
  logic sch_valid;
  sched_entry_t sch_entry;
  logic sched_wr_valid;
  core_t sched_wr_core;
  logic sched_wr_buffer;
  logic [CIRC_W-1:0] sched_wr_addr;
  sched_entry_t sched_wr_entry;
  logic start_valid[NUM_CORES];
  logic start_ready[NUM_CORES];
  decode_start_t start[NUM_CORES];
  decode_job_t buffer_job[NUM_CORES][2];
  logic release_valid;
  core_t release_core;
  logic release_buffer;

  // reference state
  tracked_t pending[$];
  bit slot_busy[NUM_SLOTS];
  buffer_model_t buffers[NUM_CORES][2];
  int start_order[NUM_CORES][$];
  logic [SCHEDULE_LATENCY-1:0] sch_pipe_valid;
  code_id_t sch_pipe_code[SCHEDULE_LATENCY+1];
  version_t sch_pipe_version[SCHEDULE_LATENCY+1];
  logic [CIRC_W-1:0] sch_pipe_index[SCHEDULE_LATENCY+1];
  load_cmd_t mapper_command;
  bit mapper_busy;
  int mapper_remaining;
  int jobs_sent = 0;
  int jobs_released = 0;
  int next_id = 0;
  int assignment_count = 0;
  int idle_choices = 0;
  int reuse_count[NUM_CORES][2];
  int start_ready_percent = 70;
  bit idle_before;
  bit assign_idle;
  bit load_seen;
  bit new_command;

  ks_dispatcher #(
      .NUM_CORES(NUM_CORES),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .i_params         (params),
      .o_load_valid     (load_valid),
      .i_load_ready     (load_ready),
      .o_load           (load),
      .i_load_end_valid (load_end_valid),
      .i_load_end_core  (load_end_core),
      .i_load_end_buffer(load_end_buffer),
      .o_sch_en         (sch_en),
      .o_sch_code       (sch_code),
      .o_sch_version    (sch_version),
      .o_sch_index      (sch_index),
      .i_sch_valid      (sch_valid),
      .i_sch_entry      (sch_entry),
      .o_sched_wr_valid (sched_wr_valid),
      .o_sched_wr_core  (sched_wr_core),
      .o_sched_wr_buffer(sched_wr_buffer),
      .o_sched_wr_addr  (sched_wr_addr),
      .o_sched_wr_entry (sched_wr_entry),
      .o_start_valid    (start_valid),
      .i_start_ready    (start_ready),
      .o_start          (start),
      .o_buffer_job     (buffer_job),
      .i_release_valid  (release_valid),
      .i_release_core   (release_core),
      .i_release_buffer (release_buffer)
  );

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("[%0d cores] %s", NUM_CORES, message);
    end
  endtask

  // code table contents
  function automatic sched_entry_t schedule_word(input code_id_t code, input version_t version,
                                                 input int index);
    sched_entry_t entry;
    entry = sched_entry_t'({code, version, 10'(index)} * 32'h9E37_79B1 + 32'h7F4A_7C15);
    entry.last = index % 3 == 2;
    return entry;
  endfunction

  task automatic random_params();
    for (int i = 0; i < NUM_PARAMS; i++) begin
      params[i] = '0;
      params[i].valid = 1'b1;
      params[i].z256 = 1'($urandom_range(1));
      params[i].mb = 5'($urandom_range(2, 16));
      params[i].nb = 8'(params[i].mb + $urandom_range(1, 40));
      case ($urandom_range(
          5
      ))
        0: params[i].circulants = 11'd640;
        1: params[i].circulants = 11'd2;
        default: params[i].circulants = 11'($urandom_range(2, 60));
      endcase
    end
  endtask

  function automatic decode_job_t random_job(input slot_t slot);
    decode_job_t value;
    value.tag = tag_t'($urandom);
    value.slot = slot;
    value.code = code_id_t'($urandom);
    value.version = version_t'($urandom);
    value.weight_a = weight_t'($urandom);
    value.weight_b = weight_t'($urandom);
    value.class_a = class_t'($urandom);
    value.class_b = class_t'($urandom);
    value.record_a = sense_record_t'($urandom);
    value.record_b = sense_record_t'($urandom);
    value.budget = iter_t'($urandom_range(1, 63));
    value.dest = {$urandom, $urandom} & ~64'h1F;
    return value;
  endfunction

  // sequencer side: a job holds its slot until its load ends
  task automatic send_jobs(input int count, input int gap_max);
    for (int i = 0; i < count; i++) begin
      int slot;
      slot = -1;
      while (slot < 0) begin
        int first;
        first = $urandom_range(NUM_SLOTS - 1);
        for (int k = 0; k < NUM_SLOTS; k++) begin
          if (slot < 0 && !slot_busy[(first+k)%NUM_SLOTS]) slot = (first + k) % NUM_SLOTS;
        end
        if (slot < 0) @(negedge clk);
      end
      slot_busy[slot] = 1'b1;
      job_valid = 1'b1;
      job = random_job(slot_t'(slot));
      @(posedge clk);
      check(job_ready, "dispatcher refused a job");
      pending.push_back('{job: job, id: next_id});
      next_id++;
      jobs_sent++;
      @(negedge clk);
      job_valid = 1'b0;
      repeat ($urandom_range(gap_max)) @(negedge clk);
    end
  endtask

  // mapper, code table, cores and writeback
  always @(negedge clk) begin
    load_end_valid <= 1'b0;
    load_ready <= rst_n && !mapper_busy && $urandom_range(3) != 0;
    for (int c = 0; c < NUM_CORES; c++)
    start_ready[c] <= rst_n && $urandom_range(99) < start_ready_percent;
    if (rst_n && mapper_busy) begin
      if (mapper_remaining == 0) begin
        load_end_valid  <= 1'b1;
        load_end_core   <= mapper_command.core;
        load_end_buffer <= mapper_command.buffer;
      end
      mapper_remaining <= mapper_remaining - 1;
    end
    sch_valid <= rst_n && sch_pipe_valid[SCHEDULE_LATENCY-1];
    sch_entry <= schedule_word(
        sch_pipe_code[SCHEDULE_LATENCY-1],
        sch_pipe_version[SCHEDULE_LATENCY-1],
        int'(sch_pipe_index[SCHEDULE_LATENCY-1])
    );

    // one release at a time, of a buffer whose decode has finished
    release_valid <= 1'b0;
    if (rst_n && $urandom_range(3) == 0) begin
      int c;
      int b;
      c = $urandom_range(NUM_CORES - 1);
      b = $urandom_range(1);
      if (buffers[c][b].finished) begin
        release_valid  <= 1'b1;
        release_core   <= core_t'(c);
        release_buffer <= 1'(b);
      end
    end
  end

  // the schedule read answers SCHEDULE_LATENCY cycles after the request, in order
  always @(posedge clk) begin
    if (!rst_n) begin
      sch_pipe_valid <= '0;
    end else begin
      sch_pipe_valid <= SCHEDULE_LATENCY'({sch_pipe_valid, sch_en});
      sch_pipe_code[0] <= sch_code;
      sch_pipe_version[0] <= sch_version;
      sch_pipe_index[0] <= sch_index;
      for (int i = 1; i <= SCHEDULE_LATENCY; i++) begin
        sch_pipe_code[i] <= sch_pipe_code[i-1];
        sch_pipe_version[i] <= sch_pipe_version[i-1];
        sch_pipe_index[i] <= sch_pipe_index[i-1];
      end
    end
  end

  task automatic clear_model();
    pending.delete();
    for (int s = 0; s < NUM_SLOTS; s++) slot_busy[s] = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      start_order[c].delete();
      for (int b = 0; b < 2; b++) begin
        buffers[c][b].busy = 1'b0;
        buffers[c][b].started = 1'b0;
        buffers[c][b].finished = 1'b0;
      end
    end
    mapper_busy = 1'b0;
    load_seen   = 1'b0;
  endtask

  // monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!job_ready && !load_valid && !sch_en && !sched_wr_valid,
            "handshake output high in reset");
      for (int c = 0; c < NUM_CORES; c++) check(!start_valid[c], "start valid in reset");
      clear_model();
    end else begin
      // the dispatcher chose its core from the state of two edges ago
      begin
        bit idle_now;
        idle_now = 1'b0;
        for (int k = 0; k < NUM_CORES; k++)
        if (!buffers[k][0].busy && !buffers[k][1].busy) idle_now = 1'b1;
        new_command = load_valid && !load_seen;
        if (new_command) assign_idle = idle_before;
        idle_before = idle_now;
        load_seen   = load_valid;
      end

      // jobs leave the queue in arrival order, to a free buffer, idle cores first
      if (new_command) begin
        tracked_t expected;
        int c;
        int b;
        c = int'(load.core);
        b = int'(load.buffer);
        check(pending.size() != 0, "load without a job");
        if (pending.size() != 0) begin
          expected = pending.pop_front();
          check(
              load.slot == expected.job.slot && load.weight_a == expected.job.weight_a &&
                load.weight_b == expected.job.weight_b && load.class_a == expected.job.class_a &&
                load.class_b == expected.job.class_b,
              $sformatf("load command of job %0d", expected.id));
          check(load.params == params[{expected.job.code, expected.job.version}],
                "load parameters");
          check(c < NUM_CORES && !buffers[c][b].busy, "load into a busy buffer");
          if (assign_idle) begin
            check(!buffers[c][0].busy && !buffers[c][1].busy, "busy core chosen over an idle one");
            idle_choices++;
          end
          buffers[c][b].busy = 1'b1;
          buffers[c][b].loaded = 1'b0;
          buffers[c][b].started = 1'b0;
          buffers[c][b].finished = 1'b0;
          buffers[c][b].copied = 0;
          buffers[c][b].job = expected.job;
          buffers[c][b].assigned_at = cycle;
          for (int i = 0; i < CIRC_MAX; i++) buffers[c][b].written[i] = 1'b0;
          start_order[c].push_back(b);
          assignment_count++;
        end
      end

      // schedule copies
      if (sched_wr_valid) begin
        buffer_model_t buffer;
        buffer = buffers[sched_wr_core][sched_wr_buffer];
        check(buffer.busy && !buffer.started, "schedule write to a buffer that is not loading");
        check(!buffer.written[sched_wr_addr], $sformatf(
              "schedule entry %0d written twice", sched_wr_addr));
        check(sched_wr_entry == schedule_word(
              buffer.job.code, buffer.job.version, int'(sched_wr_addr)), "schedule entry value");
        buffers[sched_wr_core][sched_wr_buffer].written[sched_wr_addr] = 1'b1;
        buffers[sched_wr_core][sched_wr_buffer].copied++;
      end

      if (load_end_valid) begin
        buffers[load_end_core][load_end_buffer].loaded = 1'b1;
        check(slot_busy[mapper_command.slot], "load end of a free slot");
        slot_busy[mapper_command.slot] = 1'b0;
        mapper_busy = 1'b0;
      end

      // starts in assignment order, only after the load and the whole schedule copy
      for (int c = 0; c < NUM_CORES; c++) begin
        if (start_valid[c] && start_ready[c]) begin
          int b;
          buffer_model_t buffer;
          b = int'(start[c].buffer);
          buffer = buffers[c][b];
          check(buffer.busy && buffer.loaded && !buffer.started, "start of a buffer not loaded");
          check(buffer.copied == int'(params[{buffer.job.code, buffer.job.version}].circulants),
                $sformatf("start after %0d schedule entries", buffer.copied));
          check(start[c].budget == buffer.job.budget, "start budget");
          check(start[c].params == params[{buffer.job.code, buffer.job.version}],
                "start parameters");
          check(start_order[c].size() != 0 && start_order[c][0] == b, "start out of order");
          if (start_order[c].size() != 0) void'(start_order[c].pop_front());
          buffers[c][b].started = 1'b1;
        end
      end

      if (release_valid) begin
        buffer_model_t buffer;
        buffer = buffers[release_core][release_buffer];
        check(buffer_job[release_core][release_buffer] == buffer.job, "buffer job at release");
        buffers[release_core][release_buffer].busy = 1'b0;
        buffers[release_core][release_buffer].started = 1'b0;
        buffers[release_core][release_buffer].finished = 1'b0;
        reuse_count[release_core][release_buffer]++;
        jobs_released++;
      end

      if (load_valid && load_ready) begin
        check(!mapper_busy, "load while the mapper is busy");
        mapper_command = load;
        mapper_busy = 1'b1;
        mapper_remaining = $urandom_range(4, 80);
      end

      // decodes finish after a while, and the writeback model then releases them
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int b = 0; b < 2; b++) begin
          if (buffers[c][b].started && !buffers[c][b].finished && $urandom_range(15) == 0)
            buffers[c][b].finished = 1'b1;
        end
      end

      // the buffer job stays readable from assignment to release
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int b = 0; b < 2; b++) begin
          if (buffers[c][b].busy)
            check(buffer_job[c][b] == buffers[c][b].job, "buffer job changed while in use");
        end
      end
    end
  end

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while ((pending.size() != 0 || jobs_released < jobs_sent) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(pending.size() == 0 && jobs_released == jobs_sent, $sformatf(
          "%0d of %0d jobs released after %0d cycles", jobs_released, jobs_sent, waited));
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;
    void'($urandom(SEED));
    job_valid = 1'b0;
    job = '0;
    release_valid = 1'b0;
    load_end_valid = 1'b0;
    sch_valid = 1'b0;
    random_params();
    clear_model();
    repeat (3) @(negedge clk);

    // a job in the first cycle after reset
    job_valid = 1'b1;
    job = random_job('0);
    slot_busy[0] = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    check(job_ready, "job refused in the first cycle after reset");
    pending.push_back('{job: job, id: next_id});
    next_id++;
    jobs_sent++;
    @(negedge clk);
    job_valid = 1'b0;
    wait_drained(5000);

    // bursts that fill every slot, then a trickle
    send_jobs(JOBS / 2, 2);
    wait_drained(200000);
    start_ready_percent = 100;
    send_jobs(JOBS / 4, 300);
    wait_drained(200000);

    // cores that rarely take a start, so both buffers wait loaded
    start_ready_percent = 1;
    send_jobs(JOBS / 4, 2);
    wait_drained(200000);
    start_ready_percent = 30;

    // reset with every queue busy, then traffic again
    fork
      send_jobs(JOBS, 1);
    join_none
    repeat (2000) @(negedge clk);
    disable fork;
    job_valid = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    jobs_sent = 0;
    jobs_released = 0;
    random_params();
    rst_n = 1'b1;
    send_jobs(JOBS / 4, 3);
    wait_drained(200000);

    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < 2; b++)
      check(reuse_count[c][b] >= 2, $sformatf(
            "core %0d buffer %0d used %0d times", c, b, reuse_count[c][b]));
    end
    $display("dispatcher_bench %0d cores: %0d assignments, %0d to idle cores", NUM_CORES,
             assignment_count, idle_choices);
    done = 1'b1;
  end

endmodule
