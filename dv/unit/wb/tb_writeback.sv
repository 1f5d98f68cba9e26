module tb_writeback;

  import ks_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  localparam int NUM_CORES = 4;
  localparam int NUM_PARAMS = NUM_CODES * NUM_VERSIONS;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef enum int {
    BUFFER_EMPTY,
    BUFFER_BUSY,
    BUFFER_READABLE
  } buffer_use_e;

  class wb_job;
    int id;
    int tag;
    int code_index;
    int core;
    int buffer;
    int z;
    int columns;
    int bytes;
    bit converged;
    bit crc_good;
    bit host_error;
    bit error_first;
    int bursts_done;
    int iterations;
    int first_read = -1;
    addr_t dest;
    byte unsigned data[];
    logic [LANES-1:0] garbage;
    int responses_due;
    int beats_written;
    bit resulted;

    function bit dma_expected();
      return converged && crc_good;
    endfunction

    function logic [LANES-1:0] column(input int index);
      logic [LANES-1:0] bits;
      bits = garbage;
      for (int k = 0; k < z; k++) bits[k] = data[(index*z+k)/8][(index*z+k)%8];
      return bits;
    endfunction
  endclass

  typedef struct {
    int               due;
    logic [LANES-1:0] data;
  } unload_reply_t;

  typedef struct {
    addr_t addr;
    int    beats;
    int    job_id;
  } burst_record_t;

  typedef struct {
    logic [HOST_DATA_W-1:0]   data;
    logic [HOST_DATA_W/8-1:0] strb;
    logic                     last;
  } beat_record_t;

  typedef struct {
    int         due;
    logic [1:0] resp;
    int         job_id;
  } response_record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  // dut ports
  logic done_valid[NUM_CORES];
  logic done_ready[NUM_CORES];
  decode_done_t done[NUM_CORES];
  decode_job_t buffer_job[NUM_CORES][2];
  code_params_t params[NUM_PARAMS];
  logic unload_valid[NUM_CORES];
  logic unload_buffer;
  column_t unload_column;
  logic unload_data_valid[NUM_CORES];
  logic [LANES-1:0] unload_data[NUM_CORES];
  logic wr_addr_valid;
  logic wr_addr_ready;
  axi_addr_t wr_addr;
  logic wr_data_valid;
  logic wr_data_ready;
  axi_wdata_t wr_data;
  logic wr_resp_valid;
  logic wr_resp_ready;
  logic [1:0] wr_resp;
  logic result_valid;
  logic result_ready;
  pass_result_t result;
  logic cal_start;
  tag_t cal_tag;
  slot_t cal_slot;
  logic cal_z256;
  logic cal_column_valid;
  column_t cal_column;
  logic [LANES-1:0] cal_data;
  logic cal_crc_valid;
  logic cal_crc_good;
  logic release_valid;
  core_t release_core;
  logic release_buffer;

  // models
  wb_job jobs[int];
  wb_job held[NUM_CORES][2];
  buffer_use_e use_of[NUM_CORES][2];
  int finish_queue[NUM_CORES][$];
  int finish_due[NUM_CORES];
  unload_reply_t replies[NUM_CORES][$];
  int expected_order[$];
  burst_record_t bursts[$];
  beat_record_t beats[$];
  response_record_t responses[$];
  byte unsigned memory[addr_t];
  addr_t next_dest = 64'h0000_0012_3400_0000;
  int next_id = 0;
  int next_tag = 0;
  bit traffic_on = 1'b0;
  bit manual_done = 1'b0;
  bit aligned_finish = 1'b0;
  int new_job_percent = 5;
  int ready_percent = 70;
  int response_delay_max = 40;
  int unload_latency_max = 4;
  int error_percent = 10;
  int bad_crc_percent = 25;

  // coverage of the cases the test must reach
  int dma_jobs = 0;
  int crc_failures = 0;
  int unconverged = 0;
  int host_errors = 0;
  int page_splits = 0;
  int partial_beats = 0;
  int results_seen = 0;
  int simultaneous_dones = 0;
  int fastest_data = 1 << 30;
  int fastest_check = 1 << 30;

  ks_writeback #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_done_valid    (done_valid),
      .o_done_ready    (done_ready),
      .i_done          (done),
      .i_buffer_job    (buffer_job),
      .i_params        (params),
      .o_unload_valid  (unload_valid),
      .o_unload_buffer (unload_buffer),
      .o_unload_column (unload_column),
      .i_unload_valid  (unload_data_valid),
      .i_unload_data   (unload_data),
      .o_wr_addr_valid (wr_addr_valid),
      .i_wr_addr_ready (wr_addr_ready),
      .o_wr_addr       (wr_addr),
      .o_wr_data_valid (wr_data_valid),
      .i_wr_data_ready (wr_data_ready),
      .o_wr_data       (wr_data),
      .i_wr_resp_valid (wr_resp_valid),
      .o_wr_resp_ready (wr_resp_ready),
      .i_wr_resp       (wr_resp),
      .o_result_valid  (result_valid),
      .i_result_ready  (result_ready),
      .o_result        (result),
      .o_release_valid (release_valid),
      .o_release_core  (release_core),
      .o_release_buffer(release_buffer),
      .o_cal_start     (cal_start),
      .o_cal_tag       (cal_tag),
      .o_cal_slot      (cal_slot),
      .o_cal_z256      (cal_z256),
      .o_cal_column_valid(cal_column_valid),
      .o_cal_column    (cal_column),
      .o_cal_data      (cal_data),
      .o_cal_crc_valid (cal_crc_valid),
      .o_cal_crc_good  (cal_crc_good),
      .i_cal_claimed   (cal_tag[0])
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_writeback watchdog at cycle %0d", cycle);
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // codes: Z, Nb, Mb
  task automatic set_params();
    int shapes[NUM_PARAMS][3] = '{
        '{256, 144, 16},
        '{128, 37, 4},
        '{128, 20, 2},
        '{256, 7, 2},
        '{128, 3, 2},
        '{256, 160, 2},
        '{128, 160, 3},
        '{256, 18, 16}
    };
    for (int i = 0; i < NUM_PARAMS; i++) begin
      params[i] = '0;
      params[i].valid = 1'b1;
      params[i].z256 = shapes[i][0] == 256;
      params[i].nb = COL_W'(shapes[i][1]);
      params[i].mb = (ROW_W + 1)'(shapes[i][2]);
      params[i].circulants = (CIRC_W + 1)'(shapes[i][1] * 2);
    end
  endtask

  // a decoded word whose last four data bytes hold the CRC of the others, maybe broken
  function automatic wb_job make_job(input int core, input int buffer);
    wb_job job;
    int unsigned crc;
    job = new();
    job.id = next_id++;
    job.tag = next_tag;
    next_tag = (next_tag + 1) % TAGS_MAX;
    job.code_index = $urandom_range(NUM_PARAMS - 1);
    job.core = core;
    job.buffer = buffer;
    job.z = params[job.code_index].z256 ? 256 : 128;
    job.columns = int'(params[job.code_index].nb) - int'(params[job.code_index].mb);
    job.bytes = job.columns * job.z / 8;
    job.converged = $urandom_range(4) != 0;
    job.iterations = $urandom_range(1, 63);
    job.host_error = $urandom_range(99) < error_percent;
    job.error_first = $urandom_range(1);
    job.data = new[job.bytes];
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < job.bytes - 4; i++) begin
      job.data[i] = 8'($urandom);
      crc = ks_crc32c_byte(crc, int'(job.data[i]));
    end
    crc = ~crc;
    for (int i = 0; i < 4; i++) job.data[job.bytes-4+i] = crc[8*i+:8];
    job.crc_good = 1'b1;
    if ($urandom_range(99) < bad_crc_percent) begin
      int position;
      position = $urandom_range(job.bytes * 8 - 1);
      job.data[position/8][position%8] = !job.data[position/8][position%8];
      job.crc_good = 1'b0;
    end
    for (int w = 0; w < LANES / 32; w++) job.garbage[32*w+:32] = $urandom;

    // destinations next to and across 4 KiB boundaries
    case ($urandom_range(
        3
    ))
      0: job.dest = next_dest + 64'h1000 - 64'(32 * $urandom_range(1, 20));
      1: job.dest = next_dest + 64'h1000;
      default: job.dest = next_dest + 64'(32 * $urandom_range(0, 127));
    endcase
    next_dest = next_dest + 64'h4000;
    jobs[job.id] = job;
    return job;
  endfunction

  // cores: a buffer is filled, decoded, reported done, read and released
  always @(negedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!manual_done) done_valid[c] <= 1'b0;
      unload_data_valid[c] <= 1'b0;
      if (rst_n) begin
        for (int b = 0; b < 2; b++) begin
          if (traffic_on && use_of[c][b] == BUFFER_EMPTY && $urandom_range(
                  99
              ) < new_job_percent) begin
            wb_job job;
            job = make_job(c, b);
            held[c][b] = job;
            use_of[c][b] = BUFFER_BUSY;
            buffer_job[c][b].tag <= tag_t'(job.tag);
            buffer_job[c][b].code <= code_id_t'(job.code_index / 2);
            buffer_job[c][b].version <= version_t'(job.code_index % 2);
            buffer_job[c][b].dest <= job.dest;
            buffer_job[c][b].slot <= slot_t'($urandom);
            buffer_job[c][b].budget <= iter_t'($urandom);
            finish_queue[c].push_back(b);
            if (finish_queue[c].size() == 1) finish_due[c] = finish_time(60);
          end
        end
        if (!manual_done && finish_queue[c].size() != 0 && finish_due[c] <= cycle) begin
          wb_job job;
          job = held[c][finish_queue[c][0]];
          done_valid[c] <= 1'b1;
          done[c].buffer <= 1'(finish_queue[c][0]);
          done[c].converged <= job.converged;
          done[c].iterations <= iter_t'(job.iterations);
        end
        if (replies[c].size() != 0 && replies[c][0].due <= cycle) begin
          unload_reply_t reply;
          reply = replies[c].pop_front();
          unload_data_valid[c] <= 1'b1;
          unload_data[c] <= reply.data;
        end
      end
    end
    wr_addr_ready <= rst_n && $urandom_range(99) < ready_percent;
    wr_data_ready <= rst_n && $urandom_range(99) < ready_percent;
    result_ready  <= rst_n && $urandom_range(99) < ready_percent;
    wr_resp_valid <= 1'b0;
    if (rst_n && responses.size() != 0 && responses[0].due <= cycle) begin
      response_record_t response;
      response = responses.pop_front();
      wr_resp_valid <= 1'b1;
      wr_resp <= response.resp;
      jobs[response.job_id].responses_due--;
    end
  end

  task automatic clear_models();
    for (int c = 0; c < NUM_CORES; c++) begin
      finish_queue[c].delete();
      replies[c].delete();
      for (int b = 0; b < 2; b++) begin
        held[c][b]   = null;
        use_of[c][b] = BUFFER_EMPTY;
      end
    end
    expected_order.delete();
    bursts.delete();
    beats.delete();
    responses.delete();
    jobs.delete();
  endtask

  // decodes end at random, or on a common grid so that several cores finish together
  function automatic int finish_time(input int spread);
    if (aligned_finish) return (cycle / 64 + 1) * 64;
    return cycle + $urandom_range(1, spread);
  endfunction

  function automatic int job_at(input addr_t addr);
    foreach (jobs[id]) begin
      if (addr >= jobs[id].dest && addr < jobs[id].dest + 64'(jobs[id].bytes)) return id;
    end
    return -1;
  endfunction

  // host memory: bursts and beats are matched in order, one response per burst
  task automatic take_beats();
    while (bursts.size() != 0 && beats.size() != 0) begin
      beat_record_t beat;
      wb_job job;
      int index;
      beat  = beats.pop_front();
      job   = jobs[bursts[0].job_id];
      index = job.beats_written;
      check(beat.last == (bursts[0].beats == 1), $sformatf(
            "job %0d beat %0d last %0b", job.id, index, beat.last));
      for (int i = 0; i < HOST_DATA_W / 8; i++) begin
        int offset;
        offset = 32 * index + i;
        if (beat.strb[i]) begin
          check(offset < job.bytes, $sformatf(
                "job %0d byte %0d written past the end", job.id, offset));
          memory[job.dest+64'(offset)] = beat.data[8*i+:8];
        end else begin
          check(offset >= job.bytes, $sformatf("job %0d byte %0d not written", job.id, offset));
        end
      end
      if (beat.strb != '1) partial_beats++;
      job.beats_written++;
      bursts[0].beats--;
      if (bursts[0].beats == 0) begin
        response_record_t response;
        int due;
        due = cycle + $urandom_range(1, response_delay_max);
        if (responses.size() != 0 && responses[$].due > due) due = responses[$].due;
        response.due  = due;
        // an injected error is on the first or on the last burst of the job
        response.resp = 2'b00;
        if (job.host_error && (job.error_first ? job.bursts_done == 0 :
                               job.beats_written * 32 >= job.bytes))
          response.resp = 2'($urandom_range(2, 3));
        else if ($urandom_range(9) == 0) response.resp = 2'b01;
        response.job_id = job.id;
        job.bursts_done++;
        responses.push_back(response);
        void'(bursts.pop_front());
      end
    end
  endtask

  // monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!wr_addr_valid && !wr_data_valid && !result_valid && !release_valid,
            "handshake output high in reset");
      for (int c = 0; c < NUM_CORES; c++)
      check(!done_ready[c] && !unload_valid[c], "core handshake high in reset");
      clear_models();
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        // done handshakes give the order of service
        if (done_valid[c] && done_ready[c]) begin
          int b;
          b = finish_queue[c].pop_front();
          use_of[c][b] = BUFFER_READABLE;
          expected_order.push_back(held[c][b].id);
          if (finish_queue[c].size() != 0) finish_due[c] = finish_time(40);
        end

        // column reads of a done buffer only
        if (unload_valid[c]) begin
          wb_job job;
          unload_reply_t reply;
          int due;
          job = held[c][unload_buffer];
          check(job != null && use_of[c][unload_buffer] == BUFFER_READABLE, $sformatf(
                "read of core %0d buffer %0d that is not done", c, unload_buffer));
          if (job != null) begin
            if (job.first_read < 0) job.first_read = cycle;
            check(int'(unload_column) < job.columns, $sformatf(
                  "read of column %0d of %0d", unload_column, job.columns));
            due = cycle + $urandom_range(unload_latency_max);
            if (replies[c].size() != 0 && replies[c][$].due > due) due = replies[c][$].due;
            reply.due  = due;
            reply.data = job.column(int'(unload_column));
            replies[c].push_back(reply);
          end
        end
      end
      begin
        int waiting;
        waiting = 0;
        for (int c = 0; c < NUM_CORES; c++) if (done_valid[c]) waiting++;
        if (waiting > 1) simultaneous_dones++;
      end

      if (release_valid) begin
        wb_job job;
        job = held[release_core][release_buffer];
        // reading time of a default-code word with the host always ready
        if (job != null && job.code_index == 0 && ready_percent == 100) begin
          int span;
          span = cycle - job.first_read;
          if (job.dma_expected() && span < fastest_data) fastest_data = span;
          if (!job.dma_expected() && span < fastest_check) fastest_check = span;
        end
        check(job != null && use_of[release_core][release_buffer] == BUFFER_READABLE,
              "release of a buffer that is not done");
        check(replies[release_core].size() == 0, "release before the reads returned");
        use_of[release_core][release_buffer] = BUFFER_EMPTY;
        held[release_core][release_buffer]   = null;
      end

      // host write client
      if (wr_addr_valid && wr_addr_ready) begin
        burst_record_t burst;
        int id;
        id = job_at(wr_addr.addr);
        check(id >= 0, $sformatf("write burst to %h outside every job", wr_addr.addr));
        check(wr_addr.len < 16, $sformatf("burst of %0d beats", wr_addr.len + 1));
        check(wr_addr.addr[4:0] == 0, "burst address not aligned to a beat");
        check(wr_addr.addr[63:12] == (wr_addr.addr + 64'(32 * wr_addr.len)) >> 12, $sformatf(
              "burst at %h of %0d beats crosses 4 KiB", wr_addr.addr, wr_addr.len + 1));
        if (id >= 0) begin
          wb_job job;
          job = jobs[id];
          check(job.dma_expected(), $sformatf("data write for job %0d that must not write", id));
          check(!job.resulted, "data write after the pass result");
          check(wr_addr.addr == job.dest + 64'(32 * (job.beats_written + pending_beats(id))),
                "bursts out of address order");
          if ((wr_addr.addr + 64'(32 * wr_addr.len)) >> 12 != job.dest >> 12 ||
              (job.dest + 64'(job.bytes) - 1) >> 12 != job.dest >> 12)
            page_splits++;
          job.responses_due++;
          burst.addr   = wr_addr.addr;
          burst.beats  = int'(wr_addr.len) + 1;
          burst.job_id = id;
          bursts.push_back(burst);
        end
      end
      if (wr_data_valid && wr_data_ready) begin
        beat_record_t beat;
        beat.data = wr_data.data;
        beat.strb = wr_data.strb;
        beat.last = wr_data.last;
        beats.push_back(beat);
      end
      take_beats();
      if (wr_resp_valid) check(wr_resp_ready, "write response not taken");

      // pass results in the order the done buffers were taken
      if (result_valid && result_ready) begin
        check(expected_order.size() != 0, "result without a done buffer");
        if (expected_order.size() != 0) begin
          wb_job job;
          job = jobs[expected_order.pop_front()];
          check(result.tag == tag_t'(job.tag), $sformatf(
                "result tag %0d, expected %0d", result.tag, job.tag));
          check(result.converged == job.converged && result.crc_ok == job.crc_good, $sformatf(
                "job %0d result converged %0b crc %0b, expected %0b %0b",
                job.id,
                result.converged,
                result.crc_ok,
                job.converged,
                job.crc_good
                ));
          check(result.iterations == iter_t'(job.iterations), "result iterations");
          check(result.calibrated == (job.tag % 2 == 1 && job.converged && job.crc_good), $sformatf(
                "job %0d calibrated %0b", job.id, result.calibrated));
          check(result.host_error == (job.dma_expected() && job.host_error), $sformatf(
                "job %0d host error %0b", job.id, result.host_error));
          if (job.dma_expected()) begin
            check(job.responses_due == 0 && !pending_response(job.id),
                  "result before the last write response");
            for (int i = 0; i < job.bytes; i++) begin
              if (!memory.exists(job.dest + 64'(i)) || memory[job.dest+64'(i)] != job.data[i]) begin
                check(1'b0, $sformatf("job %0d byte %0d wrong in host memory", job.id, i));
                break;
              end
            end
            dma_jobs++;
            if (job.host_error) host_errors++;
          end
          if (!job.converged) unconverged++;
          else if (!job.crc_good) crc_failures++;
          job.resulted = 1'b1;
          results_seen++;
          jobs.delete(job.id);
        end
      end
    end
  end

  function automatic int pending_beats(input int id);
    int count;
    count = 0;
    foreach (bursts[i]) if (bursts[i].job_id == id) count += bursts[i].beats;
    return count;
  endfunction

  function automatic bit pending_response(input int id);
    foreach (responses[i]) if (responses[i].job_id == id) return 1'b1;
    return 1'b0;
  endfunction

  task automatic quiet_inputs();
    traffic_on = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      done_valid[c] = 1'b0;
      done[c] = '0;
      unload_data_valid[c] = 1'b0;
      unload_data[c] = '0;
      for (int b = 0; b < 2; b++) buffer_job[c][b] = '0;
    end
    wr_resp_valid = 1'b0;
    wr_resp = '0;
  endtask

  task automatic run_until_drained(input int jobs_wanted);
    int first;
    first = next_id;
    traffic_on = 1'b1;
    while (next_id - first < jobs_wanted) @(negedge clk);
    traffic_on = 1'b0;
    while (jobs.num() != 0) @(negedge clk);
  endtask

  initial begin
    void'($urandom(32'd4242));
    quiet_inputs();
    set_params();
    check(ks_crc32c_string("123456789") == 32'hE306_9283, "model CRC check value");
    repeat (3) @(negedge clk);

    // a done in the first cycle after reset
    begin
      wb_job job;
      job = make_job(2, 1);
      held[2][1] = job;
      use_of[2][1] = BUFFER_BUSY;
      finish_queue[2].push_back(1);
      finish_due[2] = 0;
      buffer_job[2][1].tag = tag_t'(job.tag);
      buffer_job[2][1].code = code_id_t'(job.code_index / 2);
      buffer_job[2][1].version = version_t'(job.code_index % 2);
      buffer_job[2][1].dest = job.dest;
      manual_done = 1'b1;
      done_valid[2] = 1'b1;
      done[2].buffer = 1'b1;
      done[2].converged = job.converged;
      done[2].iterations = iter_t'(job.iterations);
      rst_n = 1'b1;
      @(posedge clk);
      check(done_ready[2], "done refused in the first cycle after reset");
      @(negedge clk);
      done_valid[2] = 1'b0;
      manual_done   = 1'b0;
      while (jobs.num() != 0) @(negedge clk);
    end

    // every code shape, slow host
    run_until_drained(200);
    // a fast host and all cores finishing close together
    ready_percent = 100;
    response_delay_max = 3;
    new_job_percent = 40;
    run_until_drained(200);
    // cores finishing on the same cycles
    aligned_finish = 1'b1;
    run_until_drained(100);
    aligned_finish = 1'b0;
    // a stalling host and late responses
    ready_percent = 15;
    response_delay_max = 300;
    new_job_percent = 10;
    run_until_drained(60);

    // reset with reads, bursts and responses in flight
    ready_percent = 60;
    response_delay_max = 40;
    traffic_on = 1'b1;
    repeat (3000) @(negedge clk);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_until_drained(100);

    check(dma_jobs > 50 && crc_failures > 20 && unconverged > 20 && host_errors > 5, $sformatf(
          "cases reached: %0d data, %0d crc failures, %0d unconverged, %0d host errors",
          dma_jobs,
          crc_failures,
          unconverged,
          host_errors
          ));
    check(page_splits > 20 && partial_beats > 10 && simultaneous_dones > 20, $sformatf(
          "cases reached: %0d page splits, %0d partial beats, %0d simultaneous dones",
          page_splits,
          partial_beats,
          simultaneous_dones
          ));
    $display("tb_writeback: %0d results, %0d with data, %0d crc failures, %0d unconverged",
             results_seen, dma_jobs, crc_failures, unconverged);
    $display("tb_writeback: default code, first read to release: %0d cycles with data, %0d without",
             fastest_data, fastest_check);
    if (errors == 0) $display("PASS tb_writeback");
    else $display("FAIL tb_writeback %0d errors", errors);
    $finish;
  end

endmodule
