`timescale 1ns / 1ps

module tb_sense_path #(
    parameter int    PORTS = 4,
    parameter int    SLOTS = 16,
    parameter int    TAGS  = 128,
    parameter string NAME  = "tb_sense_path"
);
  import ks_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  localparam int VERSIONS = NUM_CODES * NUM_VERSIONS;
  localparam int WATCHDOG = 400000;
  localparam int VIEW_BASE = 'h400;
  localparam int SCHED_BASE = 'h800;
  localparam real INGEST_TARGET = 0.66;

  // model codes, loaded into code ids of the same number, version 0
  localparam int CODE_DEFAULT = 0;
  localparam int CODE_SMALL = 1;
  localparam int CODE_DEGREE16 = 2;
  localparam int KS_P_Z = 1;
  localparam int KS_P_NB = 3;
  localparam int KS_P_E = 4;
  localparam int KS_TEST_SMALL = 0;
  localparam int KS_TEST_COL_DEGREE16 = 4;
  localparam int KS_TEST_Z256 = 'h100;
  localparam int KS_CH_AWGN = 0;
  localparam int SNR_MDB = 4500;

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

  `include "sense_dut.svh"

  // Handshake outputs are low in every reset cycle. A read return can still show in the first
  // one, since it belongs to a read taken before the reset, but not after the first reset edge.
  bit in_reset_r = 1'b0;

  always @(posedge clk) begin
    in_reset_r <= !rst_n;
    if (!rst_n && (s_tready != '0 || slot_req_ready || slot_grant_valid || report_valid ||
                   load_rd_ready || cal_rd_ready)) begin
      $error("ready or valid output high in reset: tready %b, slot request %b, grant %b, report %b, load %b, calibration %b",
             s_tready, slot_req_ready, slot_grant_valid, report_valid, load_rd_ready, cal_rd_ready);
      errors++;
    end
    if (!rst_n && in_reset_r && (load_rd_data_valid || cal_rd_data_valid)) begin
      $error("read data valid in reset: load %b, calibration %b", load_rd_data_valid,
             cal_rd_data_valid);
      errors++;
    end
  end

  `include "csr_tasks.svh"

  task automatic load_code(input int code);
    int count;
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
    begin
      int unsigned status;
      bit error;
      do csr(1'b0, CODE_STATUS, 0, status, error); while (status[0]);
      if (status[7:4] != 0) $fatal(1, "%s: code %0d refused with %0d", NAME, code, status[7:4]);
    end
  endtask

  // frames and jobs
  typedef struct {
    int handle;
    int code;
    int tag;
    int slot;
    int gen;
    int z;
    int nb;
    int beats;
  } job_t;

  int expected_dropped = 0;
  int expected_short = 0;
  int expected_long = 0;
  int next_tag = 0;
  int unsigned frame_seed = 100;

  function automatic locator_t locator_of(input int handle, input int replica);
    locator_t locator;
    locator.channel = 8'(replica * 8 + handle % 8);
    locator.die = 8'(handle % 4);
    locator.block = 16'(handle * 37 + replica);
    locator.page = 16'(handle * 11 + 3);
    return locator;
  endfunction

  function automatic int make_frame(input int code);
    int handle;
    locator_t locator;
    frame_seed++;
    handle = ks_frame_new_data(code, frame_seed);
    if (handle < 0) $fatal(1, "%s: no frame", NAME);
    for (int r = 0; r < REPLICAS; r++) begin
      locator = locator_of(handle, r);
      void'(ks_frame_locator(handle, r, locator.channel, locator.die, locator.block, locator.page));
      void'(ks_frame_read(handle, r, KS_CH_AWGN, SNR_MDB, 0, frame_seed * 2 + r));
    end
    return handle;
  endfunction

  // slot requests are granted in order, so one requester at a time waits for its grant
  semaphore requester = new(1);

  task automatic request_slot(inout job_t job, input logic [1:0] open);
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

  function automatic job_t new_job(input int code);
    job_t job;
    job.code = code;
    job.handle = make_frame(code);
    job.z = ks_code_param(code, KS_P_Z);
    job.nb = ks_code_param(code, KS_P_NB);
    job.beats = 3 * job.nb * job.z / STREAM_W;
    return job;
  endfunction

  function automatic xfer_id_t xfer_of(input job_t job, input int replica);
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
    bit check_weight;
    int sweight;
    int zcount;
  } expect_t;

  expect_t expected[int];
  int reports_seen = 0;

  function automatic int key_of(input int slot, input int replica, input int gen);
    return (slot << 12) | (replica << 11) | gen;
  endfunction

  task automatic expect_report(input job_t job, input int replica, input packet_status_e status,
                               input int zcount);
    expect_t want;
    want.tag = job.tag;
    want.status = status;
    want.check_weight = status != PACKET_SHORT;
    want.sweight = ks_frame_syndrome_weight(job.handle, replica);
    want.zcount = status == PACKET_SHORT ? zcount : ks_frame_zero_count(job.handle, replica);
    expected[key_of(job.slot, replica, job.gen)] = want;
  endtask

  always @(posedge clk) begin
    if (rst_n && report_valid && report_ready) begin
      int key;
      key = key_of(int'(report.slot), int'(report.replica), int'(report.gen));
      reports_seen++;
      if (!expected.exists(key)) begin
        $error("unexpected report %p", report);
        errors++;
      end else begin
        expect_t want;
        want = expected[key];
        expected.delete(key);
        if (int'(report.tag) != want.tag || report.status != want.status ||
            int'(report.zcount) != want.zcount ||
            (want.check_weight && int'(report.sweight) != want.sweight)) begin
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
    while (expected.size() != 0 && cycle - start < 20000) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d reports missing", what, expected.size());
      errors++;
      expected.delete();
    end
  endtask

  // stream drivers
  typedef struct {
    int handle;
    int replica;
    xfer_id_t xfer;
    int length;
    int beats;
    bit last;
    int stall_at;
    bit chained;
  } packet_t;

  bit gaps = 1'b0;
  bit stall_hold  [PORTS];
  int stalled_at  [PORTS];
  int busy_ports  [PORTS];
  int beats_taken [PORTS];

  function automatic logic [STREAM_W-1:0] beat_data(input packet_t packet, input int beat);
    int word;
    int plane;
    if (beat >= packet.length) return {$urandom(), $urandom()};
    word  = beat / 3;
    plane = beat % 3;
    return {
      ks_frame_plane_word(packet.handle, packet.replica, plane, 2 * word + 1),
      ks_frame_plane_word(packet.handle, packet.replica, plane, 2 * word)
    };
  endfunction

  // zeros of the hard plane among the first beats of a packet, counted here
  function automatic int zeros_sent(input packet_t packet, input int beats);
    int zeros;
    zeros = 0;
    for (int b = 0; b < beats && b < packet.length; b += 3) begin
      zeros += STREAM_W - $countones(beat_data(packet, b));
    end
    return zeros;
  endfunction

  task automatic send(input int port, input packet_t packet);
    int beat;
    beat = 0;
    busy_ports[port]++;
    while (beat < packet.beats) begin
      @(negedge clk);
      if (!rst_n) break;
      if (beat == packet.stall_at && stall_hold[port]) begin
        s_tvalid[port]   = 1'b0;
        stalled_at[port] = beat;
        continue;
      end
      if (gaps && $urandom_range(0, 3) == 0) begin
        s_tvalid[port] = 1'b0;
        continue;
      end
      s_tvalid[port] = 1'b1;
      s_tdata[port]  = beat_data(packet, beat);
      s_tlast[port]  = packet.last && beat == packet.beats - 1;
      s_tuser[port]  = packet.xfer;
      @(posedge clk);
      if (s_tready[port]) beat++;
    end
    // a chained packet leaves its last beat up for the next one to replace
    if (!packet.chained) begin
      @(negedge clk);
      s_tvalid[port] = 1'b0;
      s_tlast[port]  = 1'b0;
    end
    busy_ports[port]--;
  endtask

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && s_tvalid[p] && s_tready[p]) beats_taken[p]++;
    end
  end

  function automatic packet_t packet_of(input job_t job, input int replica);
    packet_t packet;
    packet.handle = job.handle;
    packet.replica = replica;
    packet.xfer = xfer_of(job, replica);
    packet.length = job.beats;
    packet.beats = job.beats;
    packet.last = 1'b1;
    packet.stall_at = -1;
    packet.chained = 1'b0;
    return packet;
  endfunction

  // random report backpressure
  bit report_stalls = 1'b0;
  bit report_hold = 1'b0;

  always @(negedge clk) begin
    report_ready <= !report_hold && !(report_stalls && $urandom_range(0, 2) == 0);
  end

  // mapper reads, checked against the descrambled planes of the model
  typedef struct {
    int slot;
    int column;
  } column_read_t;

  int slot_handle[SLOTS];
  int slot_z[SLOTS];
  bit [1:0] slot_check[SLOTS];
  column_read_t load_expect[$];
  int load_taken_at[$];
  int loads_held = 0;
  int columns_checked = 0;

  task automatic check_column(input string source, input column_read_t read,
                              input logic [LANES-1:0] data[REPLICAS][PLANES]);
    for (int r = 0; r < REPLICAS; r++) begin
      if (slot_check[read.slot][r]) begin
        for (int k = 0; k < LANES; k++) begin
          int pattern;
          pattern = k < slot_z[read.slot] ? ks_frame_pattern(
              slot_handle[read.slot], r, read.column * slot_z[read.slot] + k) : 0;
          for (int p = 0; p < PLANES; p++) begin
            if (data[r][p][k] !== pattern[p]) begin
              $error("%s read of slot %0d column %0d replica %0d plane %0d lane %0d: %b, expected %b",
                     source, read.slot, read.column, r, p, k, data[r][p][k], pattern[p]);
              errors++;
            end
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      load_expect.delete();
      load_taken_at.delete();
    end else if (load_rd_data_valid) begin
      if (load_expect.size() == 0) begin
        $error("load data valid with no load read outstanding");
        errors++;
      end else begin
        column_read_t read;
        int latency;
        read = load_expect.pop_front();
        latency = cycle - load_taken_at.pop_front();
        if (latency < SOFT_READ_LATENCY) begin
          $error("load data %0d cycles after its read, expected at least %0d", latency,
                 SOFT_READ_LATENCY);
          errors++;
        end
        if (latency > SOFT_READ_LATENCY) loads_held++;
        check_column("load", read, rd_data);
        if (slot_check[read.slot] != 0) columns_checked++;
      end
    end
  end

  // Calibration reads of the slot being loaded, taken in every cycle and ahead of a load read of
  // the same slot, with their data the shared read latency after the handshake.
  localparam int CAL_LATENCY = SOFT_READ_LATENCY;

  typedef struct {
    column_read_t read;
    int           due;
  } cal_read_t;

  bit        cal_on = 1'b0;
  int        cal_slot = 0;
  int        cal_columns = 1;
  cal_read_t cal_expect[$];
  int        cal_columns_checked = 0;

  always @(negedge clk) begin
    cal_rd_valid = 1'b0;
    if (rst_n && cal_on && $urandom_range(0, 2) == 0) begin
      cal_rd_valid  = 1'b1;
      cal_rd_slot   = slot_t'(cal_slot);
      cal_rd_column = column_t'($urandom_range(0, cal_columns - 1));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_expect.delete();
    end else begin
      if (!cal_rd_ready) begin
        $error("calibration read held back");
        errors++;
      end
      if (cal_rd_valid && cal_rd_ready) begin
        cal_expect.push_back('{'{int'(cal_rd_slot), int'(cal_rd_column)}, cycle + CAL_LATENCY});
      end
      if (cal_rd_data_valid) begin
        if (cal_expect.size() == 0 || cal_expect[0].due != cycle) begin
          $error("calibration data valid with no read %0d cycles before", CAL_LATENCY);
          errors++;
          cal_expect.delete();
        end else begin
          column_read_t read;
          read = cal_expect.pop_front().read;
          check_column("calibration", read, rd_data);
          if (slot_check[read.slot] != 0) cal_columns_checked++;
        end
      end else if (cal_expect.size() != 0 && cal_expect[0].due <= cycle) begin
        $error("calibration read of slot %0d column %0d not answered after %0d cycles",
               cal_expect[0].read.slot, cal_expect[0].read.column, CAL_LATENCY);
        errors++;
        void'(cal_expect.pop_front());
      end
    end
  end

  task automatic load_slot(input int slot, input int columns, input bit with_end);
    int column;
    column = 0;
    while (column < columns) begin
      @(negedge clk);
      if (!rst_n) break;
      if (gaps && $urandom_range(0, 4) == 0) begin
        load_rd_valid = 1'b0;
        continue;
      end
      load_rd_valid  = 1'b1;
      load_rd_slot   = slot_t'(slot);
      load_rd_column = column_t'(column);
      @(posedge clk);
      if (load_rd_ready) begin
        load_expect.push_back('{slot, column});
        load_taken_at.push_back(cycle);
        column++;
      end
    end
    @(negedge clk);
    load_rd_valid = 1'b0;
    if (with_end) end_load(slot);
  endtask

  // A load ends only once every read of it has returned its data, as the mapper ends it.
  task automatic end_load(input int slot);
    while (rst_n && load_expect.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    load_end_valid = 1'b1;
    load_end_slot  = slot_t'(slot);
    @(negedge clk);
    load_end_valid = 1'b0;
  endtask

  task automatic check_slot(input job_t job, input logic [1:0] replicas, input bit with_end);
    slot_handle[job.slot] = job.handle;
    slot_z[job.slot] = job.z;
    slot_check[job.slot] = replicas;
    cal_slot = job.slot;
    cal_columns = job.nb;
    cal_on = 1'b1;
    load_slot(job.slot, job.nb, 1'b0);
    cal_on = 1'b0;
    if (with_end) end_load(job.slot);
    repeat (6) @(negedge clk);
    slot_check[job.slot] = '0;
  endtask

  task automatic check_counters(input string what);
    expect_reg(DROPPED_PACKETS, expected_dropped, {what, ": dropped packets"});
    expect_reg(SHORT_PACKETS, expected_short, {what, ": short packets"});
    expect_reg(LONG_PACKETS, expected_long, {what, ": long packets"});
  endtask

  task automatic release_job(input job_t job);
    pulse_free(job.slot);
    void'(ks_frame_free(job.handle));
  endtask

  // jobs whose two replicas arrive on the given ports, checked end to end
  task automatic run_jobs(input int code, input int jobs_wanted, input bit check_banks,
                          input string what);
    job_t jobs  [$];
    int   count;
    count = jobs_wanted > SLOTS ? SLOTS : jobs_wanted;
    for (int j = 0; j < count; j++) begin
      job_t job;
      job = new_job(code);
      request_slot(job, 2'b11);
      jobs.push_back(job);
    end
    foreach (jobs[j]) begin
      for (int r = 0; r < REPLICAS; r++) expect_report(jobs[j], r, PACKET_OK, 0);
    end
    fork
      for (int p = 0; p < PORTS; p++) begin
        automatic int port = p;
        fork
          for (int j = 0; j < jobs.size(); j++) begin
            for (int r = 0; r < REPLICAS; r++) begin
              if ((2 * j + r) % PORTS == port) send(port, packet_of(jobs[j], r));
            end
          end
        join_none
      end
    join
    wait fork;
    wait_reports(what);
    foreach (jobs[j]) begin
      if (check_banks && j < 2) check_slot(jobs[j], 2'b11, 1'b1);
      else release_job(jobs[j]);
    end
  endtask

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      s_tdata[p] = '0;
      s_tuser[p] = '0;
      stall_hold[p] = 1'b0;
      stalled_at[p] = -1;
      busy_ports[p] = 0;
      beats_taken[p] = 0;
    end
    for (int s = 0; s < SLOTS; s++) slot_check[s] = '0;
  end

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
    repeat (4) @(negedge clk);
    expect_reg(SLOTS_FREE, SLOTS, {what, ": free slots"});
  endtask

  initial begin
    if (ks_code_load_default(
            CODE_DEFAULT
        ) != 0 || ks_code_make_test(
            CODE_SMALL, KS_TEST_SMALL, 3
        ) != 0 || ks_code_make_test(
            CODE_DEGREE16, KS_TEST_COL_DEGREE16 | KS_TEST_Z256, 4
        ) != 0) begin
      $fatal(1, "%s: the model refused its codes", NAME);
    end

    repeat (4) @(negedge clk);
    leave_reset("first cycle after reset");
    load_code(CODE_DEFAULT);
    load_code(CODE_SMALL);
    load_code(CODE_DEGREE16);

    // default code, two jobs on four ports, banks compared with the model
    run_jobs(CODE_DEFAULT, 2, 1'b1, "default code");

    // Z of 128 with random gaps and report backpressure
    gaps = 1'b1;
    report_stalls = 1'b1;
    run_jobs(CODE_SMALL, 6, 1'b1, "Z of 128");

    // columns of sixteen circulants
    run_jobs(CODE_DEGREE16, 2, 1'b0, "column degree 16");
    check_counters("clean traffic");

    // a short and a long packet
    begin
      job_t job;
      packet_t short_packet;
      packet_t long_packet;
      job = new_job(CODE_DEFAULT);
      request_slot(job, 2'b11);
      short_packet = packet_of(job, 0);
      short_packet.beats = 700;
      long_packet = packet_of(job, 1);
      long_packet.beats = job.beats + 25;
      expect_report(job, 0, PACKET_SHORT, zeros_sent(short_packet, 700));
      expect_report(job, 1, PACKET_LONG, 0);
      fork
        send(0, short_packet);
        send(1, long_packet);
      join
      wait_reports("short and long");
      expected_short++;
      expected_long++;
      check_counters("short and long");
      release_job(job);
    end

    // packets back to back on one port: a short one ending on the beat after a column write, a
    // whole one, and a one-beat packet right after its last beat
    begin
      job_t job;
      job_t other;
      packet_t short_packet;
      packet_t whole;
      packet_t one_beat;
      bit gaps_before;
      job = new_job(CODE_DEFAULT);
      other = new_job(CODE_DEFAULT);
      request_slot(job, 2'b11);
      request_slot(other, 2'b01);
      short_packet = packet_of(job, 0);
      short_packet.beats = job.nb / 2 * (3 * job.z / STREAM_W) + 1;
      short_packet.chained = 1'b1;
      whole = packet_of(job, 1);
      whole.chained = 1'b1;
      one_beat = packet_of(other, 0);
      one_beat.beats = 1;
      expect_report(job, 0, PACKET_SHORT, zeros_sent(short_packet, short_packet.beats));
      expect_report(job, 1, PACKET_OK, 0);
      expect_report(other, 0, PACKET_SHORT, zeros_sent(one_beat, 1));
      gaps_before = gaps;
      gaps = 1'b0;
      send(0, short_packet);
      send(0, whole);
      send(0, one_beat);
      gaps = gaps_before;
      wait_reports("back to back");
      expected_short += 2;
      check_counters("back to back");
      check_slot(job, 2'b10, 1'b1);
      void'(ks_frame_free(job.handle));
      release_job(other);
    end

    // a transfer duplicated on two ports
    begin
      job_t job;
      packet_t decoy;
      job = new_job(CODE_SMALL);
      request_slot(job, 2'b11);
      for (int r = 0; r < REPLICAS; r++) expect_report(job, r, PACKET_OK, 0);
      gaps = 1'b0;
      // the copy on the higher port carries other data, so only the lower port's copy matches
      decoy = packet_of(job, 0);
      decoy.handle = make_frame(CODE_SMALL);
      fork
        send(0, packet_of(job, 0));
        send(1, decoy);
      join
      fork
        begin
          send(0, packet_of(job, 1));
          send(0, packet_of(job, 1));
        end
        begin
          repeat (30) @(negedge clk);
          send(1, packet_of(job, 1));
        end
      join
      gaps = 1'b1;
      wait_reports("duplicates");
      expected_dropped += 3;
      check_counters("duplicates");
      check_slot(job, 2'b11, 1'b1);
    end

    // a stalled packet resumed after its slot was reused
    begin
      job_t old_job;
      job_t new_job_same_slot;
      job_t fillers[$];
      packet_t stale;
      old_job = new_job(CODE_DEFAULT);
      request_slot(old_job, 2'b11);
      stale = packet_of(old_job, 0);
      stale.stall_at = 900;
      stall_hold[0] = 1'b1;
      stalled_at[0] = -1;
      fork
        send(0, stale);
      join_none
      wait (stalled_at[0] == 900);
      pulse_close(old_job.slot, 0);
      pulse_close(old_job.slot, 1);
      pulse_free(old_job.slot);
      forever begin
        job_t job;
        job = new_job(CODE_DEFAULT);
        request_slot(job, 2'b11);
        if (job.slot == old_job.slot) begin
          new_job_same_slot = job;
          break;
        end
        fillers.push_back(job);
      end
      if (new_job_same_slot.gen == old_job.gen) begin
        $error("slot %0d reused with generation %0d unchanged", old_job.slot, old_job.gen);
        errors++;
      end
      for (int r = 0; r < REPLICAS; r++) expect_report(new_job_same_slot, r, PACKET_OK, 0);
      fork
        send(1, packet_of(new_job_same_slot, 0));
        if (PORTS > 2) send(2, packet_of(new_job_same_slot, 1));
      join
      if (PORTS <= 2) send(1, packet_of(new_job_same_slot, 1));
      wait_reports("reused slot");
      stall_hold[0] = 1'b0;
      wait (busy_ports[0] == 0);
      repeat (20) @(negedge clk);
      expected_dropped++;
      check_counters("stale packet");
      check_slot(new_job_same_slot, 2'b11, 1'b1);
      foreach (fillers[i]) release_job(fillers[i]);
      void'(ks_frame_free(old_job.handle));
    end

    // a packet of a transfer closed before it starts
    begin
      job_t job;
      job = new_job(CODE_SMALL);
      request_slot(job, 2'b01);
      expect_report(job, 0, PACKET_OK, 0);
      fork
        send(0, packet_of(job, 0));
        send(1, packet_of(job, 1));
      join
      wait_reports("replica without a transfer");
      expected_dropped++;
      pulse_close(job.slot, 0);
      send(PORTS - 1, packet_of(job, 0));
      repeat (20) @(negedge clk);
      expected_dropped++;
      check_counters("closed transfers");
      release_job(job);
    end

    // reports held back until many packets have ended
    report_hold = 1'b1;
    fork
      run_jobs(CODE_SMALL, 8, 1'b0, "held reports");
      begin
        repeat (1500) @(negedge clk);
        report_hold = 1'b0;
      end
    join

    // full rate on every port while loads read other slots
    begin
      job_t filled[$];
      job_t streaming[$];
      int taken_before[PORTS];
      int start;
      int cycles;
      bit loading;
      gaps = 1'b0;
      report_stalls = 1'b0;
      for (int j = 0; j < 2; j++) begin
        job_t job;
        job = new_job(CODE_DEFAULT);
        request_slot(job, 2'b11);
        filled.push_back(job);
        for (int r = 0; r < REPLICAS; r++) expect_report(job, r, PACKET_OK, 0);
      end
      fork
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          fork
            for (int k = port; k < 2 * REPLICAS; k += PORTS) begin
              send(port, packet_of(filled[k/2], k % 2));
            end
          join_none
        end
      join
      wait fork;
      wait_reports("slots to load");
      for (int j = 0; j < PORTS; j++) begin
        job_t job;
        job = new_job(CODE_DEFAULT);
        request_slot(job, 2'b11);
        streaming.push_back(job);
        for (int r = 0; r < REPLICAS; r++) expect_report(job, r, PACKET_OK, 0);
      end
      loading = 1'b1;
      fork
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          fork
            begin
              send(port, packet_of(streaming[port], 0));
              send(port, packet_of(streaming[(port+1)%PORTS], 1));
            end
          join_none
        end
        begin
          repeat (200) @(negedge clk);
          for (int p = 0; p < PORTS; p++) taken_before[p] = beats_taken[p];
          start = cycle;
          for (int k = 0; k < 8; k++) load_slot(filled[k%2].slot, filled[k%2].nb, 1'b0);
          cycles = cycle - start;
          for (int p = 0; p < PORTS; p++) begin
            real rate;
            rate = real'(beats_taken[p] - taken_before[p]) / real'(cycles);
            $display("%s: port %0d took %0.3f beats a cycle over %0d cycles of loads", NAME, p,
                     rate, cycles);
            if (rate < INGEST_TARGET) begin
              $error("port %0d ingest rate %0.3f during loads, below %0.2f", p, rate,
                     INGEST_TARGET);
              errors++;
            end
          end
        end
      join
      wait fork;
      loading = 1'b0;
      wait_reports("full rate");
      check_slot(filled[0], 2'b11, 1'b1);
      release_job(filled[1]);
      foreach (streaming[j]) release_job(streaming[j]);
      gaps = 1'b1;
      report_stalls = 1'b1;
    end
    check_counters("after full rate");
    repeat (10) @(negedge clk);
    expect_reg(SLOTS_FREE, SLOTS, "free slots after the jobs");

    // reset in mid-traffic
    begin
      job_t jobs[$];
      for (int j = 0; j < 2; j++) begin
        job_t job;
        job = new_job(CODE_DEFAULT);
        request_slot(job, 2'b11);
        jobs.push_back(job);
      end
      fork
        for (int p = 0; p < PORTS; p++) begin
          automatic int port = p;
          fork
            for (int k = port; k < 2 * REPLICAS; k += PORTS) begin
              send(port, packet_of(jobs[k/2], k % 2));
            end
          join_none
        end
        begin
          repeat (600) @(negedge clk);
          rst_n = 1'b0;
        end
      join
      wait fork;
      repeat (3) @(negedge clk);
      expected.delete();
      foreach (jobs[j]) void'(ks_frame_free(jobs[j].handle));
    end
    leave_reset("first cycle after a reset in traffic");
    load_code(CODE_DEFAULT);
    run_jobs(CODE_DEFAULT, 2, 1'b1, "after reset");
    check_counters("after reset");

    repeat (20) @(negedge clk);
    $display("%s: %0d reports, %0d load and %0d calibration columns checked, %0d loads held by calibration",
             NAME, reports_seen, columns_checked, cal_columns_checked, loads_held);
    if (cal_columns_checked == 0 || loads_held == 0) begin
      $error("calibration reads not exercised");
      errors++;
    end
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s %0d errors", NAME, errors);
    $finish;
  end

endmodule
