`timescale 1ns / 1ps

module tb_ingest_channel #(
    parameter int    PORTS  = 4,
    parameter int    SLOTS  = 16,
    parameter int    TAGS   = 128,
    parameter string SUFFIX = ""
);
  import ks_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  localparam int VERSIONS = NUM_CODES * NUM_VERSIONS;
  localparam int WATCHDOG = 600000;
  localparam int VIEW_BASE = 'h400;
  localparam int SCHED_BASE = 'h800;
  localparam int KS_P_Z = 1;
  localparam int KS_P_NB = 3;
  localparam int KS_P_E = 4;
  localparam int KS_P_MAX_COL_DEGREE = 9;
  localparam int KS_CH_AWGN = 0;
  localparam int SNR_MDB = 4500;
  localparam int COLUMNS_ALL = 1 << COL_W;

  // model codes, loaded into code ids of the same number, version 0
  localparam int CODE_Z128_LIGHT = 0;
  localparam int CODE_Z256_LIGHT = 1;
  localparam int CODE_Z128_HEAVY = 2;
  localparam int CODE_Z256_HEAVY = 3;

  // registers
  localparam int CODE_SELECT = 'h1000;
  localparam int CODE_ADDR = 'h1004;
  localparam int CODE_DATA = 'h1008;
  localparam int CODE_COMMIT = 'h100C;
  localparam int CODE_STATUS = 'h1010;
  localparam int DROPPED_PACKETS = 'h5000;
  localparam int SHORT_PACKETS = 'h5004;
  localparam int LONG_PACKETS = 'h5008;
  localparam int SLOTS_FREE = 'h500C;

  string name;
  string test;

  `include "sense_dut.svh"

  always @(posedge clk) begin
    if (!rst_n && (s_tready != '0 || slot_req_ready || slot_grant_valid || report_valid ||
                   load_rd_ready || cal_rd_ready)) begin
      $error("ready or valid output high in reset: tready %b", s_tready);
      errors++;
    end
  end

  `include "csr_tasks.svh"

  task automatic load_code(input int code);
    int count;
    int unsigned status;
    bit error;
    count = ks_code_param(code, KS_P_E);
    write_reg(CODE_SELECT, code);
    write_reg(CODE_ADDR, 0);
    write_reg(CODE_DATA, ks_code_image_word(code, 0));
    write_reg(CODE_DATA, ks_code_image_word(code, 1));
    write_reg(CODE_ADDR, VIEW_BASE);
    for (int i = 0; i < count; i++) write_reg(CODE_DATA, ks_code_image_word(code, VIEW_BASE + i));
    write_reg(CODE_ADDR, SCHED_BASE);
    for (int i = 0; i < count; i++) write_reg(CODE_DATA, ks_code_image_word(code, SCHED_BASE + i));
    write_reg(CODE_COMMIT, 1);
    do csr(1'b0, CODE_STATUS, 0, status, error); while (status[0]);
    if (status[7:4] != 0) $fatal(1, "%s: code %0d refused with %0d", name, code, status[7:4]);
  endtask

  // jobs
  typedef struct {
    int handle;
    int code;
    int tag;
    int slot;
    int gen;
    int z;
    int nb;
    int beats;
  } ingest_job_t;

  int expected_dropped = 0;
  int expected_short = 0;
  int expected_long = 0;
  int next_tag = 0;
  int unsigned frame_seed = 500;

  function automatic locator_t locator_of(input int handle, input int replica);
    locator_t locator;
    locator.channel = 8'(replica * 8 + handle % 8);
    locator.die = 8'(handle % 4);
    locator.block = 16'(handle * 41 + replica);
    locator.page = 16'(handle * 13 + 5);
    return locator;
  endfunction

  function automatic ingest_job_t new_job(input int code);
    ingest_job_t job;
    locator_t locator;
    frame_seed++;
    job.code = code;
    job.handle = ks_frame_new_data(code, frame_seed);
    if (job.handle < 0) $fatal(1, "%s: no frame", name);
    for (int r = 0; r < REPLICAS; r++) begin
      locator = locator_of(job.handle, r);
      void'(ks_frame_locator(job.handle, r, locator.channel, locator.die, locator.block,
                             locator.page));
      void'(ks_frame_read(job.handle, r, KS_CH_AWGN, SNR_MDB, 0, frame_seed * 2 + r));
    end
    job.z = ks_code_param(code, KS_P_Z);
    job.nb = ks_code_param(code, KS_P_NB);
    job.beats = 3 * job.nb * job.z / STREAM_W;
    job.slot = -1;
    job.gen = 0;
    job.tag = 0;
    return job;
  endfunction

  semaphore requester = new(1);

  task automatic request_slot(inout ingest_job_t job, input logic [1:0] open);
    requester.get();
    job.tag  = next_tag;
    next_tag = (next_tag + 1) % TAGS;
    @(negedge clk);
    slot_req_valid = 1'b1;
    slot_req = '{
        tag: tag_t'(job.tag),
        code: code_id_t'(job.code),
        version: '0,
        open: open,
        locator_a: locator_of(job.handle, 0),
        locator_b: locator_of(job.handle, 1)
    };
    do @(posedge clk); while (!slot_req_ready);
    @(negedge clk);
    slot_req_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (slot_grant_valid) break;
    end
    if (int'(slot_grant.tag) != job.tag) begin
      $error("grant for tag %0d, expected %0d", slot_grant.tag, job.tag);
      errors++;
    end
    job.slot = int'(slot_grant.slot);
    job.gen  = int'(slot_grant.gen);
    requester.put();
  endtask

  function automatic xfer_id_t xfer_of(input ingest_job_t job, input int replica);
    return '{slot: slot_t'(job.slot), replica: replica[0], gen: gen_t'(job.gen)};
  endfunction

  task automatic pulse_close(input int slot, input int replica);
    @(negedge clk);
    slot_close_valid = 1'b1;
    slot_close_slot = slot_t'(slot);
    slot_close_replica = replica[0];
    @(negedge clk);
    slot_close_valid = 1'b0;
  endtask

  task automatic pulse_free(input int slot);
    @(negedge clk);
    slot_free_valid = 1'b1;
    slot_free_slot  = slot_t'(slot);
    @(negedge clk);
    slot_free_valid = 1'b0;
  endtask

  // expected reports by transfer id
  typedef struct {
    int tag;
    packet_status_e status;
    int sweight;
    int other_sweight;
    int zcount;
  } expect_t;

  expect_t expected[int];
  expect_t optional[int];
  bit optional_seen[int];
  int reports_seen = 0;

  function automatic int key_of(input int slot, input int replica, input int gen);
    return (slot << 12) | (replica << 11) | gen;
  endfunction

  function automatic void expect_report(input ingest_job_t job, input int replica);
    expected[key_of(job.slot, replica, job.gen)] = '{
        job.tag,
        PACKET_OK,
        ks_frame_syndrome_weight(job.handle, replica),
        -1,
        ks_frame_zero_count(job.handle, replica)
    };
  endfunction

  // a packet cut after whole columns is weighed over those columns, with the zeros it delivered
  function automatic void expect_short(input ingest_job_t job, input int replica, input int columns);
    int zeros;
    int per_column;
    zeros = 0;
    per_column = 3 * job.z / STREAM_W;
    for (int beat = 0; beat < columns * per_column; beat += 3) begin
      zeros += STREAM_W - $countones({ks_frame_plane_word(job.handle, replica, 0, 2 * (beat / 3) + 1),
                                      ks_frame_plane_word(job.handle, replica, 0, 2 * (beat / 3))});
    end
    expected[key_of(job.slot, replica, job.gen)] = '{
        job.tag,
        PACKET_SHORT,
        ks_frame_partial_syndrome_weight(job.handle, replica, columns),
        -1,
        zeros
    };
  endfunction

  function automatic int hard_zeros(input ingest_job_t job, input int replica, input int beats);
    int zeros;
    zeros = 0;
    for (int beat = 0; beat < beats; beat += 3) begin
      zeros += STREAM_W - $countones({ks_frame_plane_word(job.handle, replica, 0, 2 * (beat / 3) + 1),
                                      ks_frame_plane_word(job.handle, replica, 0, 2 * (beat / 3))});
    end
    return zeros;
  endfunction

  // A packet cut inside a column is weighed over its whole columns by the report rules of the
  // sense path, but the accumulator rules give it a weight of zero. Both are taken.
  function automatic expect_t cut_report(input ingest_job_t job, input int replica,
                                         input int beats);
    int per_column;
    int columns;
    per_column = 3 * job.z / STREAM_W;
    columns = beats / per_column;
    return '{
        job.tag,
        PACKET_SHORT,
        ks_frame_partial_syndrome_weight(job.handle, replica, columns),
        beats % per_column != 0 ? 0 : -1,
        hard_zeros(job, replica, beats)
    };
  endfunction

  function automatic expect_t whole_report(input ingest_job_t job, input int replica);
    return '{
        job.tag,
        PACKET_OK,
        ks_frame_syndrome_weight(job.handle, replica),
        -1,
        ks_frame_zero_count(job.handle, replica)
    };
  endfunction

  always @(posedge clk) begin
    if (rst_n && report_valid && report_ready) begin
      int key;
      key = key_of(int'(report.slot), int'(report.replica), int'(report.gen));
      reports_seen++;
      if (!expected.exists(key) && !optional.exists(key)) begin
        $error("unexpected report %p", report);
        errors++;
      end else begin
        expect_t want;
        if (expected.exists(key)) begin
          want = expected[key];
          expected.delete(key);
        end else begin
          want = optional[key];
          optional.delete(key);
          optional_seen[key] = 1'b1;
        end
        if (int'(report.tag) != want.tag || report.status != want.status ||
            int'(report.zcount) != want.zcount ||
            (int'(report.sweight) != want.sweight && int'(report.sweight) != want.other_sweight))
        begin
          $error("report %p, expected tag %0d status %s weight %0d zeros %0d", report, want.tag,
                 want.status.name(), want.sweight, want.zcount);
          errors++;
        end
      end
    end
  end

  task automatic wait_reports(input string what);
    int start;
    start = cycle;
    while (expected.size() != 0 && cycle - start < 40000) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d reports missing", what, expected.size());
      errors++;
      expected.delete();
    end
  endtask

  // stream driver, one beat offered in every cycle
  typedef struct {
    int handle;
    int replica;
    xfer_id_t xfer;
    int beats;
    bit chained;
  } packet_t;

  int beats_taken[PORTS];
  int packet_beats[PORTS];
  int stalls[PORTS];
  int busy_ports[PORTS];
  bit debug_stalls = 1'b0;

  function automatic logic [STREAM_W-1:0] beat_data(input packet_t packet, input int beat);
    int word;
    int plane;
    word  = beat / 3;
    plane = beat % 3;
    return {
      ks_frame_plane_word(packet.handle, packet.replica, plane, 2 * word + 1),
      ks_frame_plane_word(packet.handle, packet.replica, plane, 2 * word)
    };
  endfunction

  function automatic packet_t packet_of(input ingest_job_t job, input int replica);
    return '{job.handle, replica, xfer_of(job, replica), job.beats, 1'b0};
  endfunction

  task automatic send(input int port, input packet_t packet);
    int beat;
    beat = 0;
    busy_ports[port]++;
    while (beat < packet.beats) begin
      @(negedge clk);
      if (!rst_n) break;
      s_tvalid[port] = 1'b1;
      s_tdata[port]  = beat_data(packet, beat);
      s_tlast[port]  = beat == packet.beats - 1;
      s_tuser[port]  = packet.xfer;
      @(posedge clk);
      if (s_tready[port]) beat++;
      packet_beats[port] = beat;
    end
    if (!packet.chained || !rst_n) begin
      @(negedge clk);
      s_tvalid[port] = 1'b0;
      s_tlast[port]  = 1'b0;
    end
    busy_ports[port]--;
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && s_tvalid[p] && s_tready[p]) beats_taken[p]++;
      if (rst_n && s_tvalid[p] && !s_tready[p]) begin
        stalls[p]++;
        if (debug_stalls) $display("stall port %0d cycle %0d beats %0d", p, cycle, beats_taken[p]);
      end
    end
  end

  // load reads, compared with the model where the slot's contents are known
  typedef struct {
    int slot;
    int column;
    bit check;
  } column_read_t;

  int slot_handle[SLOTS];
  int slot_z[SLOTS];
  int slot_columns[SLOTS][REPLICAS];
  column_read_t load_expect[$];
  int columns_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_expect.delete();
    end else begin
      if (load_rd_valid && load_rd_ready) begin
        load_expect.push_back('{int'(load_rd_slot), int'(load_rd_column), slot_handle[load_rd_slot] >= 0});
      end
      if (load_rd_data_valid) begin
        if (load_expect.size() == 0) begin
          $error("load data valid with no load read outstanding");
          errors++;
        end else begin
          column_read_t read;
          read = load_expect.pop_front();
          if (read.check) begin
            check_column(read);
            columns_checked++;
          end
        end
      end
    end
  end

  task automatic check_column(input column_read_t read);
    int handle;
    int z;
    handle = slot_handle[read.slot];
    z = slot_z[read.slot];
    for (int r = 0; r < REPLICAS; r++) begin
      if (read.column >= slot_columns[read.slot][r]) continue;
      for (int k = 0; k < LANES; k++) begin
        int pattern;
        pattern = k < z ? ks_frame_pattern(handle, r, read.column * z + k) : 0;
        for (int p = 0; p < PLANES; p++) begin
          if (rd_data[r][p][k] !== pattern[p]) begin
            $error("slot %0d column %0d replica %0d plane %0d lane %0d: %b, expected %b",
                   read.slot, read.column, r, p, k, rd_data[r][p][k], pattern[p]);
            errors++;
            return;
          end
        end
      end
    end
  endtask

  task automatic read_slot(input int slot, input int columns);
    for (int column = 0; column < columns; column++) begin
      @(negedge clk);
      load_rd_valid  = 1'b1;
      load_rd_slot   = slot_t'(slot);
      load_rd_column = column_t'(column);
      do @(posedge clk); while (!load_rd_ready);
    end
    @(negedge clk);
    load_rd_valid = 1'b0;
  endtask

  // reads both replicas back and ends the load, which releases the slot
  task automatic check_slot(input ingest_job_t job, input int columns_a = -1,
                            input int columns_b = -1);
    slot_handle[job.slot] = job.handle;
    slot_z[job.slot] = job.z;
    slot_columns[job.slot][0] = columns_a < 0 ? job.nb : columns_a;
    slot_columns[job.slot][1] = columns_b < 0 ? job.nb : columns_b;
    read_slot(job.slot, job.nb);
    repeat (SOFT_READ_LATENCY + 8) @(negedge clk);
    slot_handle[job.slot] = -1;
    load_end_valid = 1'b1;
    load_end_slot  = slot_t'(job.slot);
    @(negedge clk);
    load_end_valid = 1'b0;
    void'(ks_frame_free(job.handle));
  endtask

  task automatic check_counters(input string what);
    expect_reg(DROPPED_PACKETS, expected_dropped, {what, ": dropped packets"});
    expect_reg(SHORT_PACKETS, expected_short, {what, ": short packets"});
    expect_reg(LONG_PACKETS, expected_long, {what, ": long packets"});
  endtask

  task automatic expect_free_slots(input int count, input string what);
    repeat (10) @(negedge clk);
    expect_reg(SLOTS_FREE, count, {what, ": free slots"});
  endtask

  // Every port streams two packets back to back at one beat a cycle: replica A of job p, then
  // replica B of the job of the next port. Reports and banks are compared with the model.
  bit loads_beside = 1'b0;
  ingest_job_t beside[$];

  task automatic full_rate(input int code_even, input int code_odd, input string what,
                           input bit must_stall, input int short_columns = 0);
    ingest_job_t jobs[$];
    int taken_before[PORTS];
    int stalls_before[PORTS];
    int start;
    int cycles;
    for (int p = 0; p < PORTS; p++) begin
      ingest_job_t job;
      job = new_job(p % 2 == 0 ? code_even : code_odd);
      request_slot(job, 2'b11);
      jobs.push_back(job);
      if (short_columns > 0) expect_short(job, 0, short_columns + p);
      else expect_report(job, 0);
      expect_report(job, 1);
    end
    if (short_columns > 0) expected_short += PORTS;
    for (int p = 0; p < PORTS; p++) begin
      taken_before[p]  = beats_taken[p];
      stalls_before[p] = stalls[p];
    end
    start = cycle;
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        begin
          packet_t first;
          first = packet_of(jobs[port], 0);
          first.chained = 1'b1;
          if (short_columns > 0) first.beats = (short_columns + port) * 3 * jobs[port].z / STREAM_W;
          send(port, first);
          send(port, packet_of(jobs[(port+1)%PORTS], 1));
        end
      join_none
    end
    @(negedge clk);
    if (loads_beside) begin
      do foreach (beside[j]) read_slot(beside[j].slot, beside[j].nb); while (busy_ports.sum() != 0);
    end
    wait fork;
    cycles = cycle - start;
    wait_reports(what);
    for (int p = 0; p < PORTS; p++) begin
      int taken;
      int low;
      taken = beats_taken[p] - taken_before[p];
      low = stalls[p] - stalls_before[p];
      $display("%s: %s: port %0d took %0d beats in %0d cycles (%0.3f a cycle), tready low under a valid beat in %0d cycles",
               name, what, p, taken, cycles, real'(taken) / real'(cycles), low);
      if (must_stall && low == 0) begin
        $error("%s: port %0d never held tready low, though its accumulator takes longer than a column",
               what, p);
        errors++;
      end
      if (!must_stall && low != 0) begin
        $error("%s: port %0d held tready low in %0d cycles within the full-rate limits", what, p,
               low);
        errors++;
      end
    end
    check_counters(what);
    foreach (jobs[j]) check_slot(jobs[j], short_columns > 0 ? short_columns + j : -1);
  endtask

  // first cycle after reset: every port ready, a stale beat is drained, a slot request is taken
  task automatic leave_reset(input string what);
    @(negedge clk);
    s_tvalid[0] = 1'b1;
    s_tlast[0] = 1'b1;
    s_tdata[0] = '0;
    s_tuser[0] = '{slot: 0, replica: 0, gen: 0};
    slot_req_valid = 1'b1;
    slot_req = '{tag: 7, code: 0, version: 0, open: 2'b11, locator_a: '0, locator_b: '0};
    rst_n = 1'b1;
    @(posedge clk);
    if (s_tready !== '1 || !slot_req_ready) begin
      $error("%s: ready %b and slot request ready %b in the first cycle", what, s_tready,
             slot_req_ready);
      errors++;
    end
    @(negedge clk);
    s_tvalid[0] = 1'b0;
    s_tlast[0] = 1'b0;
    slot_req_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (slot_grant_valid) break;
    end
    @(negedge clk);
    expected_dropped = 1;
    expected_short = 0;
    expected_long = 0;
    check_counters(what);
    pulse_free(int'(slot_grant.slot));
    expect_free_slots(SLOTS, what);
  endtask

  task automatic load_codes();
    for (int code = 0; code < 4; code++) load_code(code);
  endtask

  // codes at the full-rate limits, alone and while loads read two other slots
  task automatic run_rate_limits();
    debug_stalls = $test$plusargs("debug");
    full_rate(CODE_Z128_LIGHT, CODE_Z128_LIGHT, "Z of 128, 6 circulants a column", 1'b0);
    full_rate(CODE_Z256_LIGHT, CODE_Z256_LIGHT, "Z of 256, 12 circulants a column", 1'b0);
    full_rate(CODE_Z128_LIGHT, CODE_Z256_LIGHT, "6 and 12 circulants a column", 1'b0);
    full_rate(CODE_Z128_LIGHT, CODE_Z256_LIGHT,
              "a packet ending after whole columns, then a whole packet", 1'b0, 11);
    debug_stalls = 1'b0;
    for (int j = 0; j < 2; j++) begin
      ingest_job_t job;
      job = new_job(CODE_Z256_LIGHT);
      request_slot(job, 2'b11);
      for (int r = 0; r < REPLICAS; r++) expect_report(job, r);
      beside.push_back(job);
    end
    fork
      for (int p = 0; p < PORTS; p++) begin
        automatic int port = p;
        fork
          for (int k = port; k < 2 * REPLICAS; k += PORTS) send(port, packet_of(beside[k/2], k % 2));
        join_none
      end
    join
    wait fork;
    wait_reports("slots to load");
    foreach (beside[j]) begin
      slot_handle[beside[j].slot] = beside[j].handle;
      slot_z[beside[j].slot] = beside[j].z;
    end
    loads_beside = 1'b1;
    full_rate(CODE_Z128_LIGHT, CODE_Z256_LIGHT,
              "6 and 12 circulants a column beside loads of other slots", 1'b0);
    loads_beside = 1'b0;
    foreach (beside[j]) check_slot(beside[j]);
    beside.delete();
    expect_free_slots(SLOTS, "after the rate limits");
  endtask

  task automatic run_full_rate();
    full_rate(CODE_Z128_HEAVY, CODE_Z128_HEAVY, "Z of 128, 8 circulants a column", 1'b1);
    full_rate(CODE_Z256_HEAVY, CODE_Z256_HEAVY, "Z of 256, 16 circulants a column", 1'b1);
    full_rate(CODE_Z256_HEAVY, CODE_Z128_HEAVY, "both heavy codes", 1'b1);

    // reset while every port holds words behind its accumulator
    begin
      ingest_job_t jobs[$];
      for (int p = 0; p < PORTS; p++) begin
        ingest_job_t job;
        job = new_job(CODE_Z256_HEAVY);
        request_slot(job, 2'b11);
        jobs.push_back(job);
      end
      fork
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          fork
            send(port, packet_of(jobs[port], 0));
          join_none
        end
        begin
          int stalled_before;
          stalled_before = stalls.sum();
          @(negedge clk);
          while (stalls.sum() - stalled_before < 8 * PORTS && busy_ports.sum() != 0)
            @(negedge clk);
          rst_n = 1'b0;
        end
      join
      wait fork;
      repeat (3) @(negedge clk);
      foreach (jobs[j]) void'(ks_frame_free(jobs[j].handle));
    end
    leave_reset("first cycle after a reset with words waiting");
    load_codes();
    full_rate(CODE_Z128_HEAVY, CODE_Z128_HEAVY, "Z of 128, 8 circulants a column, after reset",
              1'b1);
    full_rate(CODE_Z256_HEAVY, CODE_Z256_HEAVY, "Z of 256, 16 circulants a column, after reset",
              1'b1);
    expect_free_slots(SLOTS, "after reset");
  endtask

  // Loads and then calibration reads of a slot in every cycle hold the words of a port that
  // streams into it. The port must then hold tready low after its next word.
  bit holding_load = 1'b0;
  bit holding_cal = 1'b0;
  int cal_outstanding = 0;

  task automatic hold_reads(input int slot, input bit calibration);
    while (calibration ? holding_cal : holding_load) begin
      @(negedge clk);
      if (calibration) begin
        cal_rd_valid  = 1'b1;
        cal_rd_slot   = slot_t'(slot);
        cal_rd_column = column_t'(cycle % 8);
      end else begin
        load_rd_valid  = 1'b1;
        load_rd_slot   = slot_t'(slot);
        load_rd_column = column_t'(cycle % 8);
      end
    end
    @(negedge clk);
    if (calibration) cal_rd_valid = 1'b0;
    else load_rd_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) cal_outstanding = 0;
    else begin
      if (cal_rd_valid && cal_rd_ready) cal_outstanding++;
      if (cal_rd_data_valid) cal_outstanding--;
    end
  end

  // beats a port may take of a packet whose words cannot land: the word waiting, the next word
  // and the input register
  function automatic int beats_allowed(input int z);
    return 2 * (3 * z / STREAM_W) + 4;
  endfunction

  task automatic check_held(input int port, input int taken_at_start, input int z,
                            input string what);
    int taken;
    taken = beats_taken[port] - taken_at_start;
    $display("%s: %s: port %0d took %0d beats", name, what, port, taken);
    if (taken > beats_allowed(z)) begin
      $error("%s: port %0d took %0d beats of a packet whose slot is read, at most %0d expected",
             what, port, taken, beats_allowed(z));
      errors++;
    end
    if (s_tready[port]) begin
      $error("%s: port %0d has tready high while its words wait", what, port);
      errors++;
    end
  endtask

  task automatic wait_drained(input int port, input string what);
    int start;
    start = cycle;
    while (busy_ports[port] != 0 && cycle - start < 4000) @(negedge clk);
    if (busy_ports[port] != 0) begin
      $error("%s: port %0d did not drain its packet within 4000 cycles", what, port);
      errors++;
    end
    repeat (8) @(negedge clk);
  endtask

  task automatic run_closed_word();
    ingest_job_t job;
    ingest_job_t old_job;
    ingest_job_t reused;
    ingest_job_t fillers[$];
    int start_taken;

    // a word held by a load and then a calibration read lands once the slot is free
    job = new_job(CODE_Z128_LIGHT);
    request_slot(job, 2'b11);
    for (int r = 0; r < REPLICAS; r++) expect_report(job, r);
    holding_load = 1'b1;
    fork
      hold_reads(job.slot, 1'b0);
    join_none
    repeat (4) @(negedge clk);
    start_taken = beats_taken[0];
    fork
      send(0, packet_of(job, 0));
      begin
        repeat (200) @(negedge clk);
        check_held(0, start_taken, job.z, "load of the slot");
        holding_cal = 1'b1;
        fork
          hold_reads(job.slot, 1'b1);
        join_none
        repeat (2) @(negedge clk);
        holding_load = 1'b0;
        repeat (200) @(negedge clk);
        check_held(0, start_taken, job.z, "calibration read of the slot");
        holding_cal = 1'b0;
      end
    join
    wait fork;
    send(PORTS - 1, packet_of(job, 1));
    wait_reports("word held by reads of its slot");
    if (cal_outstanding != 0) begin
      $error("%0d calibration reads unanswered", cal_outstanding);
      errors++;
    end
    check_counters("word held by reads of its slot");
    check_slot(job);
    expect_free_slots(SLOTS, "word held by reads of its slot");

    // A close while a word waits behind loads of its slot drops the word at its next check. The
    // port then drains the packet while the loads go on, and the slot stays allocated.
    old_job = new_job(CODE_Z256_LIGHT);
    request_slot(old_job, 2'b11);
    expect_report(old_job, 1);
    holding_load = 1'b1;
    fork
      hold_reads(old_job.slot, 1'b0);
    join_none
    repeat (4) @(negedge clk);
    start_taken = beats_taken[0];
    fork
      send(0, packet_of(old_job, 0));
      begin
        repeat (150) @(negedge clk);
        check_held(0, start_taken, old_job.z, "load before the close");
        pulse_close(old_job.slot, 0);
        wait_drained(0, "closed transfer");
        expected_dropped++;
        check_counters("closed transfer, slot still read");
        expect_reg(SLOTS_FREE, SLOTS - 1, "closed transfer, slot still read: free slots");
        holding_load = 1'b0;
      end
    join
    wait fork;
    send(1, packet_of(old_job, 1));
    wait_reports("other replica of the closed transfer");
    pulse_free(old_job.slot);
    void'(ks_frame_free(old_job.handle));
    expect_free_slots(SLOTS, "closed transfer");

    // a release while a word waits drops the word and returns the slot while the loads go on
    old_job = new_job(CODE_Z256_LIGHT);
    request_slot(old_job, 2'b11);
    holding_load = 1'b1;
    fork
      hold_reads(old_job.slot, 1'b0);
    join_none
    repeat (4) @(negedge clk);
    start_taken = beats_taken[0];
    fork
      send(0, packet_of(old_job, 0));
      begin
        repeat (150) @(negedge clk);
        check_held(0, start_taken, old_job.z, "load before the release");
        pulse_free(old_job.slot);
        wait_drained(0, "released slot");
        expected_dropped++;
        check_counters("released slot, still read");
        expect_reg(SLOTS_FREE, SLOTS, "released slot, still read: free slots");
        holding_load = 1'b0;
      end
    join
    wait fork;
    if (reports_seen != 3) begin
      $error("%0d reports, expected 3", reports_seen);
      errors++;
    end

    // the slot's next owner gets its own data
    forever begin
      ingest_job_t next;
      next = new_job(CODE_Z256_LIGHT);
      request_slot(next, 2'b11);
      if (next.slot == old_job.slot) begin
        reused = next;
        break;
      end
      fillers.push_back(next);
    end
    if (reused.gen == old_job.gen) begin
      $error("slot %0d reused with generation %0d unchanged", old_job.slot, old_job.gen);
      errors++;
    end
    for (int r = 0; r < REPLICAS; r++) expect_report(reused, r);
    fork
      send(PORTS - 1, packet_of(reused, 0));
      send(0, packet_of(reused, 1));
    join
    wait_reports("reused slot");
    check_counters("reused slot");
    check_slot(reused);
    foreach (fillers[j]) begin
      pulse_free(fillers[j].slot);
      void'(ks_frame_free(fillers[j].handle));
    end
    void'(ks_frame_free(old_job.handle));
    expect_free_slots(SLOTS, "after the reused slot");
  endtask

  // Every port runs four packets back to back at one beat a cycle, so that a beat that needs the
  // write register follows the beat that loads it: replica A of job p cut on the first beat of a
  // column, replica B of job p whole, then a one-beat packet right after that packet end and a
  // packet cut on the first beat of its second column.
  task automatic back_to_back(input int code_even, input int code_odd, input int stagger,
                              input string what);
    ingest_job_t jobs[$];
    ingest_job_t extras[$];
    int cut_columns[PORTS];
    for (int p = 0; p < PORTS; p++) begin
      ingest_job_t job;
      ingest_job_t extra;
      job = new_job(p % 2 == 0 ? code_even : code_odd);
      extra = new_job(p % 2 == 0 ? code_odd : code_even);
      request_slot(job, 2'b11);
      request_slot(extra, 2'b11);
      cut_columns[p] = 2 + p;
      expected[key_of(job.slot, 0, job.gen)] =
          cut_report(job, 0, cut_columns[p] * 3 * job.z / STREAM_W + 1);
      expected[key_of(job.slot, 1, job.gen)] = whole_report(job, 1);
      expected[key_of(extra.slot, 0, extra.gen)] = cut_report(extra, 0, 1);
      expected[key_of(extra.slot, 1, extra.gen)] =
          cut_report(extra, 1, 3 * extra.z / STREAM_W + 1);
      jobs.push_back(job);
      extras.push_back(extra);
    end
    expected_short += 3 * PORTS;

    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        begin
          packet_t packet;
          repeat (port * stagger) @(negedge clk);
          packet = packet_of(jobs[port], 0);
          packet.beats = cut_columns[port] * 3 * jobs[port].z / STREAM_W + 1;
          packet.chained = 1'b1;
          send(port, packet);
          packet = packet_of(jobs[port], 1);
          packet.chained = 1'b1;
          send(port, packet);
          packet = packet_of(extras[port], 0);
          packet.beats = 1;
          packet.chained = 1'b1;
          send(port, packet);
          packet = packet_of(extras[port], 1);
          packet.beats = 3 * extras[port].z / STREAM_W + 1;
          send(port, packet);
        end
      join_none
    end
    wait fork;
    wait_reports(what);
    check_counters(what);
    foreach (jobs[j]) check_slot(jobs[j], cut_columns[j]);
    foreach (extras[j]) check_slot(extras[j], 0, 1);
    expect_free_slots(SLOTS, what);
  endtask

  task automatic run_back_to_back();
    back_to_back(CODE_Z128_LIGHT, CODE_Z128_LIGHT, 0, "Z of 128, ports in step");
    back_to_back(CODE_Z256_LIGHT, CODE_Z256_LIGHT, 0, "Z of 256, ports in step");
    back_to_back(CODE_Z128_LIGHT, CODE_Z256_LIGHT, 0, "Z of 128 and 256, ports in step");
    for (int stagger = 1; stagger <= 3; stagger++) begin
      back_to_back(CODE_Z128_LIGHT, CODE_Z128_LIGHT, stagger,
                   $sformatf("Z of 128, ports %0d cycles apart", stagger));
    end
    back_to_back(CODE_Z128_HEAVY, CODE_Z128_HEAVY, 0, "Z of 128 with 8 circulants, ports in step");
    back_to_back(CODE_Z256_HEAVY, CODE_Z128_HEAVY, 1,
                 "Z of 256 with 16 and Z of 128 with 8 circulants, ports a cycle apart");
  endtask

  // A close or release swept across the cycles around the end of a packet, one cycle a run, so
  // that one run closes the transfer exactly while the end word is checked. Each packet must end
  // either in its report or in one more DROPPED_PACKETS, and once a sweep has seen a report every
  // later close must leave it.
  typedef enum int {
    END_WHOLE,
    END_CUT,
    END_ONE_BEAT
  } end_kind_e;

  int sweep_dropped;
  int sweep_reported;

  task automatic end_reject_point(input end_kind_e kind, input int code, input int offset,
                                  input bit by_release, input bit crowd, input bit follow,
                                  input string what, inout bit seen_report);
    ingest_job_t job;
    ingest_job_t others[$];
    int port;
    int before_end;
    int target_beats;
    int key;
    bit reported;
    int unsigned dropped;
    int unsigned short_count;
    int taken_start;
    expect_t want;

    job = new_job(code);
    request_slot(job, 2'b11);
    port = crowd ? PORTS - 1 : 0;
    before_end = kind == END_ONE_BEAT ? job.beats : 0;
    case (kind)
      END_WHOLE: target_beats = job.beats;
      END_CUT: target_beats = 2 * 3 * job.z / STREAM_W + 1;
      default: target_beats = 1;
    endcase
    key = key_of(job.slot, 0, job.gen);
    want = kind == END_WHOLE ? whole_report(job, 0) : cut_report(job, 0, target_beats);
    optional[key] = want;
    if (kind == END_ONE_BEAT || follow)
      expected[key_of(job.slot, 1, job.gen)] = whole_report(job, 1);
    if (crowd) begin
      for (int p = 0; p < PORTS - 1; p++) begin
        ingest_job_t other;
        other = new_job(code);
        request_slot(other, 2'b01);
        expected[key_of(other.slot, 0, other.gen)] = whole_report(other, 0);
        others.push_back(other);
      end
    end

    taken_start = beats_taken[port];
    fork
      begin
        packet_t packet;
        if (kind == END_ONE_BEAT) begin
          packet = packet_of(job, 1);
          packet.chained = 1'b1;
          send(port, packet);
        end
        packet = packet_of(job, 0);
        packet.beats = target_beats;
        packet.chained = follow;
        send(port, packet);
        if (follow) send(port, packet_of(job, 1));
      end
      for (int p = 0; p < PORTS - 1; p++) begin
        automatic int other_port = p;
        if (crowd) begin
          fork
            send(other_port, packet_of(others[other_port], 0));
          join_none
        end
      end
      begin
        int at;
        at = before_end + target_beats + (offset < 0 ? offset : 0);
        do @(negedge clk); while (beats_taken[port] - taken_start < at);
        repeat (offset > 0 ? offset : 0) @(negedge clk);
        if (by_release) begin
          slot_free_valid = 1'b1;
          slot_free_slot  = slot_t'(job.slot);
        end else begin
          slot_close_valid = 1'b1;
          slot_close_slot = slot_t'(job.slot);
          slot_close_replica = 1'b0;
        end
        @(negedge clk);
        slot_free_valid  = 1'b0;
        slot_close_valid = 1'b0;
      end
    join
    wait fork;
    wait_drained(port, what);
    wait_reports(what);
    repeat (200) @(negedge clk);

    reported = optional_seen.exists(key);
    if (!reported) optional.delete(key);
    optional_seen.delete(key);
    read_reg(DROPPED_PACKETS, dropped, 1'b0, what);
    read_reg(SHORT_PACKETS, short_count, 1'b0, what);
    $display("%s: %s, close %0d cycles after the last beat: %s", name, what, offset,
             reported ? "reported" : "dropped");
    if (reported) begin
      sweep_reported++;
      seen_report = 1'b1;
      if (kind != END_WHOLE) expected_short++;
    end else begin
      sweep_dropped++;
      expected_dropped++;
      if (seen_report) begin
        $error("%s: dropped after a close %0d cycles after the last beat, though an earlier close left the report",
               what, offset);
        errors++;
      end
    end
    if (dropped != expected_dropped || short_count != expected_short) begin
      $error("%s, close at %0d: %s, DROPPED_PACKETS %0d and SHORT_PACKETS %0d, expected %0d and %0d",
             what, offset, reported ? "reported" : "no report", dropped, short_count,
             expected_dropped, expected_short);
      errors++;
      expected_dropped = dropped;
      expected_short = short_count;
    end

    if (!by_release) pulse_free(job.slot);
    foreach (others[j]) begin
      pulse_free(others[j].slot);
      void'(ks_frame_free(others[j].handle));
    end
    void'(ks_frame_free(job.handle));
  endtask

  // a whole packet of both replicas on the outer ports, reported and read back
  task automatic whole_packets_compared(input string what);
    ingest_job_t job;
    job = new_job(CODE_Z128_LIGHT);
    request_slot(job, 2'b11);
    for (int r = 0; r < REPLICAS; r++) expect_report(job, r);
    fork
      send(0, packet_of(job, 0));
      send(PORTS - 1, packet_of(job, 1));
    join
    wait_reports(what);
    check_slot(job);
  endtask

  task automatic end_reject_sweep(input end_kind_e kind, input int code, input int first,
                                  input int last, input bit by_release, input bit crowd,
                                  input bit follow, input string what);
    bit seen_report;
    seen_report = 1'b0;
    sweep_dropped = 0;
    sweep_reported = 0;
    for (int offset = first; offset <= last; offset++) begin
      end_reject_point(kind, code, offset, by_release, crowd, follow, what, seen_report);
    end
    $display("%s: %s: %0d dropped, %0d reported", name, what, sweep_dropped, sweep_reported);
    if (sweep_dropped == 0 || sweep_reported == 0) begin
      $error("%s: the sweep did not cross the end of the packet (%0d dropped, %0d reported)", what,
             sweep_dropped, sweep_reported);
      errors++;
    end
    expect_free_slots(SLOTS, what);
  endtask

  task automatic run_end_reject();
    end_reject_sweep(END_WHOLE, CODE_Z128_LIGHT, -6, 12, 1'b0, 1'b0, 1'b0,
                     "close at the end of a whole packet");
    end_reject_sweep(END_CUT, CODE_Z256_LIGHT, -6, 12, 1'b0, 1'b0, 1'b0,
                     "close at the end of a packet cut inside a column");
    end_reject_sweep(END_ONE_BEAT, CODE_Z256_LIGHT, -6, 12, 1'b0, 1'b0, 1'b0,
                     "close at a one-beat packet after a packet end");
    end_reject_sweep(END_WHOLE, CODE_Z128_LIGHT, -6, 12, 1'b1, 1'b0, 1'b0,
                     "release at the end of a whole packet");
    end_reject_sweep(END_WHOLE, CODE_Z128_LIGHT, -6, 12, 1'b0, 1'b1, 1'b0,
                     "close at the end of a whole packet, every port ending");
    end_reject_sweep(END_CUT, CODE_Z256_LIGHT, -6, 12, 1'b0, 1'b1, 1'b0,
                     "close at the end of a cut packet, every port ending");

    // the accumulator behind with its hard queue full, and the next packet right behind
    end_reject_sweep(END_WHOLE, CODE_Z128_HEAVY, -24, 12, 1'b0, 1'b0, 1'b1,
                     "close at the end of a whole packet on 8 circulants, next packet behind");
    end_reject_sweep(END_CUT, CODE_Z128_HEAVY, -6, 20, 1'b0, 1'b1, 1'b1,
                     "close at the end of a cut packet on 8 circulants, every port, next packet behind");
    // one packet with an end word that is granted, so the test also ends with a load compared
    whole_packets_compared("whole packets after the sweeps");
  endtask

  // Calibration reads of a slot in every cycle from a cycle swept across a word time, so that in
  // some runs a word was granted in the cycle before and cannot reach the channel. The slot is
  // then released. Such a word must still land, and its slot must stay off the free list until
  // the reads stop; a word still waiting at the port is dropped and the slot returns at once.
  task automatic run_release_held();
    int held = 0;
    int returned_at_once = 0;
    for (int offset = 0; offset < 8; offset++) begin
      ingest_job_t job;
      int unsigned free_count;
      int taken_start;
      string what;
      what = $sformatf("release behind calibration reads started %0d beats in", 60 + offset);
      job = new_job(CODE_Z128_LIGHT);
      request_slot(job, 2'b11);
      taken_start = beats_taken[0];
      fork
        send(0, packet_of(job, 0));
        begin
          do @(negedge clk); while (beats_taken[0] - taken_start < 60 + offset);
          holding_cal = 1'b1;
          fork
            hold_reads(job.slot, 1'b1);
          join_none
          repeat (20) @(negedge clk);
          pulse_free(job.slot);
          repeat (20) @(negedge clk);
          read_reg(SLOTS_FREE, free_count, 1'b0, what);
          $display("%s: %s: SLOTS_FREE %0d while the reads go on", name, what, free_count);
          if (free_count == SLOTS - 1) held++;
          else if (free_count == SLOTS) returned_at_once++;
          else begin
            $error("%s: SLOTS_FREE %0d, expected %0d or %0d", what, free_count, SLOTS - 1, SLOTS);
            errors++;
          end
          holding_cal = 1'b0;
        end
      join
      wait fork;
      wait_drained(0, what);
      expected_dropped++;
      check_counters(what);
      expect_free_slots(SLOTS, what);
      void'(ks_frame_free(job.handle));
    end
    $display("%s: slot held by a granted word in %0d runs, returned at once in %0d", name, held,
             returned_at_once);
    if (held == 0 || returned_at_once == 0) begin
      $error("slot held by a granted word in %0d runs and returned at once in %0d, both expected",
             held, returned_at_once);
      errors++;
    end

    // a whole packet afterwards, so the test ends with a load compared
    whole_packets_compared("whole packets after the releases");
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      s_tdata[p] = '0;
      s_tuser[p] = '0;
      beats_taken[p] = 0;
      packet_beats[p] = 0;
      stalls[p] = 0;
      busy_ports[p] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_handle[s] = -1;
      slot_z[s] = 128;
      slot_columns[s] = '{COLUMNS_ALL, COLUMNS_ALL};
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "full_rate";
    name = {"tb_ingest_", test, SUFFIX};

    // Z of 128 with 8 circulants in every column: 80 columns of 16 rows, 640 circulants, rows of
    // 40; Z of 256 with all 16 rows in every column of 40
    if (ks_code_make_dense(CODE_Z128_LIGHT, 128, 16, 80, 6, 0, 1) != 0 ||
        ks_code_make_dense(CODE_Z256_LIGHT, 256, 16, 40, 12, 0, 2) != 0 ||
        ks_code_make_dense(CODE_Z128_HEAVY, 128, 16, 80, 8, 0, 3) != 0 ||
        ks_code_make_dense(CODE_Z256_HEAVY, 256, 16, 40, 16, 0, 4) != 0) begin
      $fatal(1, "%s: the model refused its codes", name);
    end
    if (ks_code_param(CODE_Z128_HEAVY, KS_P_E) != 640 ||
        ks_code_param(CODE_Z256_HEAVY, KS_P_E) != 640 ||
        ks_code_param(CODE_Z128_HEAVY, KS_P_MAX_COL_DEGREE) != 8 ||
        ks_code_param(CODE_Z256_HEAVY, KS_P_MAX_COL_DEGREE) != 16) begin
      $fatal(1, "%s: the heavy codes do not have 640 circulants", name);
    end

    repeat (4) @(negedge clk);
    leave_reset("first cycle after reset");
    load_codes();

    case (test)
      "full_rate": run_full_rate();
      "rate_limits": run_rate_limits();
      "closed_word": run_closed_word();
      "back_to_back": run_back_to_back();
      "end_reject": run_end_reject();
      "release_held": run_release_held();
      default: $fatal(1, "%s: unknown test", name);
    endcase

    check_counters("end");
    repeat (20) @(negedge clk);
    $display("%s: %0d reports, %0d load columns compared", name, reports_seen, columns_checked);
    if (columns_checked == 0) begin
      $error("no load column compared");
      errors++;
    end
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
