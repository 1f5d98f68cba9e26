module tb_calib;

  import ks_pkg::*;
  import ks_mapper_pkg::*;
  import ks_cal_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int MODEL_MIN_COUNT = 7;
  localparam int MODEL_SCALE = 8;
  localparam int READ_LATENCY = SOFT_READ_LATENCY;
  localparam int MAX_COLUMNS = 48;
  localparam logic [15:0] CAL_BASE = 16'h4000;
  localparam logic [15:0] LLR_BASE = 16'h2000;
  localparam longint SATURATED = 64'hFFFF_FFFF;

  typedef logic [REPLICAS-1:0][PLANES-1:0][LANES-1:0] planes_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  // calibration ports
  logic dispatch_valid = 1'b0;
  decode_job_t dispatch = '0;
  logic hold_valid;
  slot_t hold_slot;
  logic release_valid;
  logic read_start = 1'b0;
  tag_t read_tag = '0;
  slot_t read_slot = '0;
  logic read_z256 = 1'b0;
  logic read_valid = 1'b0;
  column_t read_column = '0;
  logic [LANES-1:0] read_data = '0;
  logic crc_valid = 1'b0;
  logic crc_good = 1'b0;
  logic claimed_read;
  logic cal_rd_valid;
  slot_t cal_rd_slot;
  column_t cal_rd_column;
  logic cal_rd_data_valid;
  logic [LANES-1:0] cal_rd_data[REPLICAS][PLANES];
  logic lock_req;
  logic lock_grant;
  logic wr_valid;
  class_t wr_class;
  llr_table_t wr_table;
  logic swap_valid;
  logic irq;
  csr_req_t csr_req = '0;
  csr_rsp_t rsp_cal;
  csr_rsp_t rsp_tables;
  csr_rsp_t csr_rsp;
  logic load_busy = 1'b0;
  logic swap_pending;
  logic track_valid;
  track_change_t track_change;
  llr_table_t table_a_unused;
  llr_table_t table_b_unused;

  // standalone derivation, fed preset counts
  logic derive_start = 1'b0;
  logic [SCALE_W-1:0] derive_scale = '0;
  count_t derive_min_count = '0;
  logic derive_row_read;
  class_t derive_row_class;
  count_row_t preset_row_r;
  count_row_t preset_rows[DIE_CLASSES];
  logic derive_wr_valid;
  class_t derive_wr_class;
  llr_table_t derive_wr_table;
  logic derive_done;
  logic derive_busy;

  // soft buffer and frame data
  planes_t soft_planes[MAX_COLUMNS];
  logic [LANES-1:0] decoded[MAX_COLUMNS];
  logic read_pipe_valid[READ_LATENCY-1];
  column_t read_pipe_column[READ_LATENCY-1];

  // expected state
  longint expect_count[DIE_CLASSES][BINS];
  longint expect_frames = 0;
  int expect_since = 0;
  bit claim_expected = 1'b0;
  slot_t claim_slot = '0;
  int hold_pulses = 0;
  int release_pulses = 0;
  int irq_pulses = 0;
  int swaps = 0;
  int writes_seen = 0;
  int reads_seen = 0;
  int frames_counted = 0;
  int frames_dropped = 0;
  int derivations = 0;
  int preset_classes_checked = 0;
  int clears_before = 0;
  int clears_after = 0;
  int clears_in_commit = 0;

  ks_calib dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dispatch_valid   (dispatch_valid),
      .i_dispatch         (dispatch),
      .o_hold_valid       (hold_valid),
      .o_hold_slot        (hold_slot),
      .o_release_valid    (release_valid),
      .i_read_start       (read_start),
      .i_read_tag         (read_tag),
      .i_read_slot        (read_slot),
      .i_read_z256        (read_z256),
      .i_read_valid       (read_valid),
      .i_read_column      (read_column),
      .i_read_data        (read_data),
      .i_crc_valid        (crc_valid),
      .i_crc_good         (crc_good),
      .o_claimed_read     (claimed_read),
      .o_cal_rd_valid     (cal_rd_valid),
      .i_cal_rd_ready     (rst_n),
      .o_cal_rd_slot      (cal_rd_slot),
      .o_cal_rd_column    (cal_rd_column),
      .i_cal_rd_data_valid(cal_rd_data_valid),
      .i_rd_data          (cal_rd_data),
      .o_lock_req         (lock_req),
      .i_lock_grant       (lock_grant),
      .o_wr_valid         (wr_valid),
      .o_wr_class         (wr_class),
      .o_wr_table         (wr_table),
      .o_swap_valid       (swap_valid),
      .i_swap_pending     (swap_pending),
      .o_track_valid      (track_valid),
      .o_track_change     (track_change),
      .o_irq              (irq),
      .i_csr_req          (csr_req),
      .o_csr_rsp          (rsp_cal)
  );

  ks_llr_tables tables (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_csr_req       (csr_req),
      .o_csr_rsp       (rsp_tables),
      .i_cal_lock_req  (lock_req),
      .o_cal_lock_grant(lock_grant),
      .i_cal_wr_valid  (wr_valid),
      .i_cal_wr_class  (wr_class),
      .i_cal_wr_table  (wr_table),
      .i_cal_swap_valid(swap_valid),
      .i_load_busy     (load_busy),
      .o_swap_pending  (swap_pending),
      .i_class_a       ('0),
      .i_class_b       ('0),
      .o_table_a       (table_a_unused),
      .o_table_b       (table_b_unused)
  );

  ks_cal_derive preset_derive (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (derive_start),
      .i_scale    (derive_scale),
      .i_min_count(derive_min_count),
      .o_row_read (derive_row_read),
      .o_row_class(derive_row_class),
      .i_row      (preset_row_r),
      .o_wr_valid (derive_wr_valid),
      .o_wr_class (derive_wr_class),
      .o_wr_table (derive_wr_table),
      .o_done     (derive_done),
      .o_busy     (derive_busy)
  );

  assign csr_rsp = rsp_cal | rsp_tables;

  // preset counts, read a cycle after the request as from the count RAM
  always @(posedge clk) begin
    if (derive_row_read) preset_row_r <= preset_rows[derive_row_class];
    else preset_row_r <= 'x;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_calib watchdog at cycle %0d", cycle);
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // soft buffer, the shared read latency from read to data
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < READ_LATENCY - 1; stage++) read_pipe_valid[stage] <= 1'b0;
      cal_rd_data_valid <= 1'b0;
    end else begin
      read_pipe_valid[0]  <= cal_rd_valid;
      read_pipe_column[0] <= cal_rd_column;
      for (int stage = 1; stage < READ_LATENCY - 1; stage++) begin
        read_pipe_valid[stage]  <= read_pipe_valid[stage-1];
        read_pipe_column[stage] <= read_pipe_column[stage-1];
      end
      cal_rd_data_valid <= read_pipe_valid[READ_LATENCY-2];
      if (read_pipe_valid[READ_LATENCY-2]) begin
        for (int r = 0; r < REPLICAS; r++) begin
          for (int p = 0; p < PLANES; p++) begin
            cal_rd_data[r][p] <= soft_planes[int'(read_pipe_column[READ_LATENCY-2])][r][p];
          end
        end
      end
    end
  end

  // port monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (hold_valid) hold_pulses++;
      if (release_valid) begin
        bit reads_in_flight;
        reads_in_flight = cal_rd_valid || cal_rd_data_valid;
        for (int stage = 0; stage < READ_LATENCY - 1; stage++) begin
          reads_in_flight |= read_pipe_valid[stage];
        end
        release_pulses++;
        check(claim_expected, "release without a claimed frame");
        check(!reads_in_flight, $sformatf(
              "slot %0d released while a calibration read of it is in flight", claim_slot));
      end
      if (irq) irq_pulses++;
      if (swap_valid) swaps++;
      check(!track_valid, "tracking change while tracking was never enabled");
      if (wr_valid) writes_seen++;
      if (dut.clear_write && int'(dut.commit_state_r) != 0) clears_in_commit++;
      if (cal_rd_valid) begin
        reads_seen++;
        check(cal_rd_slot == claim_slot, $sformatf(
              "calibration read of slot %0d, claimed %0d", cal_rd_slot, claim_slot));
      end
    end
  end

  // register access
  task automatic csr_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    csr_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    do @(negedge clk); while (!csr_rsp.ack);
    rdata   = csr_rsp.rdata;
    error   = csr_rsp.error;
    csr_req = '0;
  endtask

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    csr_access(1'b1, addr, wdata, rdata, error);
    check(!error, $sformatf("write of 0x%04h refused", addr));
  endtask

  task automatic csr_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    csr_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of 0x%04h refused", addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input string name);
    logic [31:0] rdata;
    csr_read(addr, rdata);
    check(rdata == value, $sformatf("%s reads 0x%08h, expected 0x%08h", name, rdata, value));
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    dispatch_valid = 1'b0;
    read_start = 1'b0;
    read_valid = 1'b0;
    crc_valid = 1'b0;
    csr_req = '0;
    derive_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    claim_expected = 1'b0;
    expect_frames = 0;
    expect_since = 0;
    for (int c = 0; c < DIE_CLASSES; c++) begin
      for (int bin = 0; bin < BINS; bin++) expect_count[c][bin] = 0;
      void'(ks_llr_table_default(c));
    end
  endtask

  function automatic decode_job_t random_job(input int classes);
    decode_job_t job;
    job = '0;
    job.tag = tag_t'($urandom);
    job.slot = slot_t'($urandom);
    job.class_a = class_t'($urandom_range(0, classes - 1));
    job.class_b = $urandom_range(0, 3) == 0 ? job.class_a :
        class_t'($urandom_range(0, classes - 1));
    job.weight_a = weight_t'($urandom_range(0, 3));
    job.weight_b = weight_t'($urandom_range(0, 3));
    if (job.weight_a == WEIGHT_ZERO && job.weight_b == WEIGHT_ZERO) job.weight_b = WEIGHT_ONE;
    return job;
  endfunction

  task automatic dispatch_job(input decode_job_t job, input bit enabled);
    bit claim;
    @(negedge clk);
    claim = enabled && !claim_expected;
    dispatch_valid = 1'b1;
    dispatch = job;
    #0;
    check(!hold_valid, "claim left in the cycle of the dispatch");
    @(negedge clk);
    dispatch_valid = 1'b0;
    check(hold_valid == claim, $sformatf("hold %0b, expected %0b", hold_valid, claim));
    if (claim) check(hold_slot == job.slot, "claimed slot");
    if (claim) begin
      claim_expected = 1'b1;
      claim_slot = job.slot;
    end
  endtask

  task automatic clear_expected();
    for (int c = 0; c < DIE_CLASSES; c++)
      for (int bin = 0; bin < BINS; bin++) expect_count[c][bin] = 0;
    expect_frames = 0;
    expect_since  = 0;
  endtask

  // One CRC read of the writeback, with random gaps between columns. A CLEAR written a given
  // number of cycles after the verdict may land before or after the frame's counts are added,
  // and CAL_FRAMES tells which.
  task automatic read_frame(input decode_job_t job, input bit claimed, input bit good,
                            input int columns, input bit z256, input int clear_after = -1);
    longint frame[REPLICAS][BINS];
    int releases_before;
    for (int r = 0; r < REPLICAS; r++) for (int bin = 0; bin < BINS; bin++) frame[r][bin] = 0;
    for (int column = 0; column < columns; column++) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int p = 0; p < PLANES; p++) begin
          for (int word = 0; word < LANES / 32; word++)
          soft_planes[column][r][p][32*word+:32] = $urandom;
        end
      end
      for (int word = 0; word < LANES / 32; word++) decoded[column][32*word+:32] = $urandom;
      if (!z256) decoded[column][LANES-1:LANES/2] = '0;
      for (int lane = 0; lane < (z256 ? LANES : LANES / 2); lane++) begin
        for (int r = 0; r < REPLICAS; r++) begin
          int pattern;
          pattern = {
            soft_planes[column][r][2][lane],
            soft_planes[column][r][1][lane],
            soft_planes[column][r][0][lane]
          };
          frame[r][2*pattern+int'(decoded[column][lane])]++;
        end
      end
    end
    releases_before = release_pulses;

    @(negedge clk);
    read_start = 1'b1;
    read_tag   = job.tag;
    read_slot  = job.slot;
    read_z256  = z256;
    @(negedge clk);
    read_start = 1'b0;
    read_z256  = 1'bx;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    for (int column = 0; column < columns; column++) begin
      read_valid  = 1'b1;
      read_column = column_t'(column);
      read_data   = decoded[column];
      @(negedge clk);
      read_valid = 1'b0;
      read_data  = 'x;
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    repeat ($urandom_range(1, 4)) @(negedge clk);
    crc_valid = 1'b1;
    crc_good  = good;
    #0;
    check(claimed_read == claimed, $sformatf("claimed read %0b, expected %0b", claimed_read, claimed
          ));
    @(negedge clk);
    crc_valid = 1'b0;
    if (clear_after >= 0) begin
      repeat (clear_after) @(negedge clk);
      csr_write(CAL_BASE + 16'h000, 32'h5);
    end

    if (claimed) begin
      logic [31:0] status;
      logic [31:0] frames_read;
      bit counted;
      int waited;
      waited  = 0;
      counted = 1'b1;
      do begin
        csr_read(CAL_BASE + 16'h010, status);
        waited++;
      end while (status[1] && waited < 100);
      check(!status[1], "claim never ended");
      check(release_pulses == releases_before + 1, "slot of the claimed frame released once");
      claim_expected = 1'b0;
      if (clear_after >= 0) begin
        clear_expected();
        csr_read(CAL_BASE + 16'h01C, frames_read);
        check(frames_read <= 1, $sformatf(
              "CAL_FRAMES %0d after CLEAR %0d cycles after the verdict", frames_read, clear_after));
        if (frames_read == 1) clears_before++;
        else clears_after++;
        counted = frames_read == 1;
      end
      if (good && counted) begin
        frames_counted++;
        for (int r = 0; r < REPLICAS; r++) begin
          int die_class;
          if ((r == 0 ? job.weight_a : job.weight_b) == WEIGHT_ZERO) continue;
          die_class = r == 0 ? job.class_a : job.class_b;
          for (int bin = 0; bin < BINS; bin++) begin
            expect_count[die_class][bin] += frame[r][bin];
            if (expect_count[die_class][bin] > SATURATED) expect_count[die_class][bin] = SATURATED;
          end
        end
        if (expect_frames != SATURATED) expect_frames++;
        if (expect_since != 16'hFFFF) expect_since++;
      end else if (!good) begin
        frames_dropped++;
      end
    end else begin
      check(release_pulses == releases_before, "release without a claimed frame");
    end
  endtask

  task automatic check_counts();
    for (int c = 0; c < DIE_CLASSES; c++) begin
      for (int bin = 0; bin < BINS; bin++) begin
        csr_write(CAL_BASE + 16'h014, {23'd0, bin[0], bin[3:1], c[4:0]});
        expect_read(CAL_BASE + 16'h018, expect_count[c][bin][31:0], $sformatf(
                    "CAL_COUNT class %0d pattern %0d bit %0d", c, bin / 2, bin % 2));
      end
    end
    expect_read(CAL_BASE + 16'h01C, expect_frames[31:0], "CAL_FRAMES");
  endtask

  task automatic check_tables(input bit shadow);
    for (int c = 0; c < DIE_CLASSES; c++) begin
      logic [31:0] word[2];
      csr_write(LLR_BASE + 16'h020, {23'd0, shadow, 3'd0, c[4:0]});
      csr_read(LLR_BASE + 16'h024, word[0]);
      csr_read(LLR_BASE + 16'h028, word[1]);
      for (int p = 0; p < PATTERNS; p++) begin
        entry_t entry;
        entry = entry_t'(word[p/4][8*(p%4)+:ENTRY_W]);
        check(int'(entry) == ks_llr_table_get(c, p), $sformatf(
              "%s table class %0d pattern %0d: %0d, expected %0d",
              shadow ? "shadow" : "active",
              c,
              p,
              entry,
              ks_llr_table_get(
                  c, p
              )
              ));
      end
    end
  endtask

  // model counts and registers, then the model's derivation
  task automatic model_derive(input int min_count, input int scale);
    void'(ks_cal_clear());
    for (int c = 0; c < DIE_CLASSES; c++) begin
      for (int bin = 0; bin < BINS; bin++) begin
        void'(ks_cal_count_set(c, bin / 2, bin % 2, expect_count[c][bin][31:0]));
      end
    end
    void'(ks_reg_set(MODEL_MIN_COUNT, min_count));
    void'(ks_reg_set(MODEL_SCALE, scale));
    void'(ks_cal_derive());
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    logic [31:0] tables_status;
    int waited;
    waited = 0;
    do begin
      csr_read(CAL_BASE + 16'h010, status);
      csr_read(LLR_BASE + 16'h014, tables_status);
      waited++;
    end while ((status[0] || tables_status[1:0] != 2'b00) && waited < 2000);
    check(!status[0] && tables_status[1:0] == 2'b00, "derivation never ended");
  endtask

  // count a batch of frames, some not claimed, some failing
  task automatic count_frames(input int frames, input int classes, input int max_columns);
    for (int frame = 0; frame < frames; frame++) begin
      decode_job_t jobs[$];
      bit claimed_of[$];
      bit enabled;
      int dispatches;
      enabled = $urandom_range(0, 7) != 0;
      dispatches = $urandom_range(1, 3);
      csr_write(CAL_BASE, {31'd0, enabled});
      for (int j = 0; j < dispatches; j++) begin
        decode_job_t job;
        bit claim;
        job = random_job(classes);
        // jobs in flight hold distinct slots
        job.slot = slot_t'(j + 4 * $urandom_range(0, 3));
        claim = enabled && !claim_expected;
        dispatch_job(job, enabled);
        jobs.push_back(job);
        claimed_of.push_back(claim);
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
      for (int j = 0; j < jobs.size(); j++) begin
        bit z256;
        z256 = $urandom_range(0, 1);
        read_frame(jobs[j], claimed_of[j], $urandom_range(0, 4) != 0, $urandom_range(1, max_columns
                   ), z256);
      end
    end
  endtask

  // preset counts through the standalone derivation
  task automatic preset_round(input int scale, input int min_count);
    int unsigned derived;
    int writes[DIE_CLASSES];
    for (int c = 0; c < DIE_CLASSES; c++) begin
      writes[c] = 0;
      for (int bin = 0; bin < BINS; bin++) begin
        int kind;
        kind = $urandom_range(0, 9);
        case (kind)
          0, 1: preset_rows[c][bin] = '0;
          2: preset_rows[c][bin] = '1;
          3: preset_rows[c][bin] = 32'hFFFF_FFFE;
          4: preset_rows[c][bin] = count_t'($urandom_range(1, 8));
          5: preset_rows[c][bin] = count_t'($urandom) >> $urandom_range(0, 31);
          default: preset_rows[c][bin] = count_t'($urandom_range(0, min_count / 8 + 2));
        endcase
      end
      if (c == 0) preset_rows[c] = '0;
      if (c == 1) preset_rows[c] = '1;
    end
    // a class exactly at the threshold and one just below it
    preset_rows[2] = '0;
    preset_rows[2][5] = count_t'(min_count);
    preset_rows[3] = '0;
    preset_rows[3][4] = count_t'(min_count) - 1;

    void'(ks_cal_clear());
    for (int c = 0; c < DIE_CLASSES; c++) begin
      for (int bin = 0; bin < BINS; bin++)
      void'(ks_cal_count_set(c, bin / 2, bin % 2, preset_rows[c][bin]));
    end

    @(negedge clk);
    derive_start = 1'b1;
    derive_scale = SCALE_W'(scale);
    derive_min_count = count_t'(min_count);
    @(negedge clk);
    derive_start = 1'b0;
    derive_scale = 'x;
    derive_min_count = 'x;
    while (derive_busy) begin
      if (derive_wr_valid) begin
        int c;
        c = int'(derive_wr_class);
        writes[c]++;
        for (int p = 0; p < PATTERNS; p++) begin
          int expected;
          expected = ks_cal_entry(preset_rows[c][2*p], preset_rows[c][2*p+1], scale);
          check(int'(derive_wr_table[p]) == expected, $sformatf(
                "preset class %0d pattern %0d scale %0d counts %0d %0d: entry %0d, expected %0d",
                c,
                p,
                scale,
                preset_rows[c][2*p],
                preset_rows[c][2*p+1],
                derive_wr_table[p],
                expected
                ));
        end
      end
      @(negedge clk);
    end
    for (int c = 0; c < DIE_CLASSES; c++) begin
      bit passes;
      passes = ks_cal_total(c) >= unsigned'(min_count);
      check(writes[c] == (passes ? 1 : 0), $sformatf(
            "preset class %0d total %0d min %0d written %0d times",
            c,
            ks_cal_total(
                c
            ),
            min_count,
            writes[c]
            ));
      preset_classes_checked++;
    end
  endtask

  // loads that hold the swap back
  always @(negedge clk) begin
    if (!rst_n) load_busy <= 1'b0;
    else if ($urandom_range(0, 19) == 0) load_busy <= !load_busy;
  end

  initial begin
    logic [31:0] rdata;
    bit error;
    int irq_before;

    reset_all();

    // register map after reset
    expect_read(CAL_BASE + 16'h000, 32'd0, "CAL_CTRL");
    expect_read(CAL_BASE + 16'h004, 32'd4096, "CAL_MIN_COUNT");
    expect_read(CAL_BASE + 16'h008, 32'd6, "CAL_SCALE");
    expect_read(CAL_BASE + 16'h00C, 32'd0, "CAL_FRAME_THRESHOLD");
    expect_read(CAL_BASE + 16'h010, 32'd0, "CAL_STATUS");
    expect_read(CAL_BASE + 16'h014, 32'd0, "CAL_COUNT_SELECT");
    expect_read(CAL_BASE + 16'h018, 32'd0, "CAL_COUNT");
    expect_read(CAL_BASE + 16'h01C, 32'd0, "CAL_FRAMES");
    csr_access(1'b0, CAL_BASE + 16'h04C, '0, rdata, error);
    check(error && rdata == '0, "read of an unmapped offset");
    csr_access(1'b1, CAL_BASE + 16'hFFC, 32'h1, rdata, error);
    check(error, "write of an unmapped offset");
    csr_write(CAL_BASE + 16'h01C, 32'h1234);
    expect_read(CAL_BASE + 16'h01C, 32'd0, "CAL_FRAMES after a write");
    csr_write(CAL_BASE + 16'h008, 32'hFFFF_FF07);
    expect_read(CAL_BASE + 16'h008, 32'd7, "CAL_SCALE width");
    csr_write(CAL_BASE + 16'h00C, 32'hFFFF_0000);
    expect_read(CAL_BASE + 16'h00C, 32'd0, "CAL_FRAME_THRESHOLD width");
    csr_write(CAL_BASE + 16'h000, 32'h7);
    expect_read(CAL_BASE + 16'h000, 32'd1, "CAL_CTRL reads ENABLE only");
    wait_idle();
    irq_pulses = 0;
    swaps = 0;
    writes_seen = 0;

    // preset counts: saturated, zero, at and below the threshold
    foreach (preset_rows[c]) preset_rows[c] = '0;
    preset_round(6, 4096);
    preset_round(0, 1);
    preset_round(255, 100000);
    preset_round(1, 0);
    preset_round(17, 32'h7FFF_FFFF);
    for (int round = 0; round < 4; round++)
    preset_round($urandom_range(0, 255), $urandom_range(0, 200000));

    // counting
    reset_all();
    count_frames(30, 4, 24);
    check_counts();
    expect_read(CAL_BASE + 16'h010, {expect_since[15:0], 16'd0}, "CAL_STATUS after counting");

    // a derivation refused while firmware holds the tables, then taken
    csr_write(LLR_BASE + 16'h000, 32'h1);
    expect_read(LLR_BASE + 16'h000, 32'h1, "firmware lock");
    csr_write(CAL_BASE + 16'h004, 32'd3000);
    csr_write(CAL_BASE + 16'h008, 32'd9);
    irq_before = irq_pulses;
    csr_write(CAL_BASE + 16'h000, 32'h2);
    expect_since = 0;
    repeat (60) @(negedge clk);
    expect_read(CAL_BASE + 16'h010, 32'h1, "CAL_STATUS busy while firmware holds the tables");
    expect_read(LLR_BASE + 16'h014, 32'h0, "LLR_STATUS while firmware holds the tables");
    check(writes_seen == 0 && swaps == 0, "calibration wrote while firmware held the tables");
    csr_write(LLR_BASE + 16'h000, 32'h0);
    model_derive(3000, 9);
    wait_idle();
    check(irq_pulses == irq_before + 1, "one interrupt per derivation");
    derivations++;
    check_tables(1'b0);
    check_tables(1'b1);
    check_counts();

    // another derivation with counts added, scale and threshold changed
    count_frames(12, 6, 40);
    csr_write(CAL_BASE + 16'h004, 32'd0);
    csr_write(CAL_BASE + 16'h008, 32'd200);
    irq_before = irq_pulses;
    csr_write(CAL_BASE + 16'h000, 32'h2);
    expect_since = 0;
    model_derive(0, 200);
    wait_idle();
    check(irq_pulses == irq_before + 1, "one interrupt per derivation");
    derivations++;
    check_tables(1'b0);

    // a derivation in which no class passes still swaps and interrupts
    csr_write(CAL_BASE + 16'h004, 32'hFFFF_FFFF);
    irq_before = irq_pulses;
    csr_write(CAL_BASE + 16'h000, 32'h2);
    expect_since = 0;
    model_derive(32'hFFFF_FFFF, 200);
    wait_idle();
    check(irq_pulses == irq_before + 1, "interrupt of an empty derivation");
    derivations++;
    check_tables(1'b0);

    // the frame threshold starts a derivation by itself
    csr_write(CAL_BASE + 16'h004, 32'd1);
    csr_write(CAL_BASE + 16'h008, 32'd6);
    csr_write(CAL_BASE + 16'h00C, 32'd2);
    irq_before = irq_pulses;
    rdata = '0;
    while (irq_pulses == irq_before && !rdata[0]) begin
      count_frames(1, 8, 8);
      csr_read(CAL_BASE + 16'h010, rdata);
    end
    if (expect_since >= 2) expect_since = 0;
    model_derive(1, 6);
    wait_idle();
    derivations++;
    check_tables(1'b0);
    csr_write(CAL_BASE + 16'h00C, 32'd0);
    expect_read(CAL_BASE + 16'h010, {expect_since[15:0], 16'd0}, "CAL_STATUS after the threshold");

    // clear
    csr_write(CAL_BASE + 16'h000, 32'h4);
    clear_expected();
    check_counts();
    expect_read(CAL_BASE + 16'h010, 32'd0, "CAL_STATUS after CLEAR");

    // CLEAR swept over the addition of one frame, each outcome whole
    for (int delay = 0; delay < 24; delay++) begin
      decode_job_t job;
      csr_write(CAL_BASE + 16'h000, 32'h5);
      clear_expected();
      job = random_job(DIE_CLASSES);
      job.weight_a = weight_t'($urandom_range(1, 3));
      job.weight_b = weight_t'($urandom_range(1, 3));
      if (delay % 4 == 3) job.class_b = job.class_a;
      else if (job.class_b == job.class_a) job.class_b = class_t'(job.class_a + 1);
      dispatch_job(job, 1'b1);
      read_frame(job, 1'b1, 1'b1, $urandom_range(1, 8), $urandom_range(0, 1), delay);
      check_counts();
      expect_read(CAL_BASE + 16'h010, {expect_since[15:0], 16'd0},
                  "CAL_STATUS after the swept CLEAR");
    end
    check(clears_before > 0 && clears_after > 0 && clears_in_commit > 0, $sformatf(
          "CLEAR sweep: %0d before the addition, %0d after it, %0d within it",
          clears_before,
          clears_after,
          clears_in_commit
          ));

    // reset in the middle of a derivation
    count_frames(6, 4, 16);
    csr_write(CAL_BASE + 16'h004, 32'd0);
    csr_write(CAL_BASE + 16'h000, 32'h2);
    while (!wr_valid) @(negedge clk);
    repeat ($urandom_range(0, 40)) @(negedge clk);
    reset_all();
    check_counts();
    expect_read(CAL_BASE + 16'h010, 32'd0, "CAL_STATUS after a reset in a derivation");
    expect_read(LLR_BASE + 16'h014, 32'd0, "LLR_STATUS after a reset in a derivation");
    check_tables(1'b0);
    check_tables(1'b1);

    // reset in the middle of a count
    csr_write(CAL_BASE + 16'h000, 32'h1);
    begin
      decode_job_t job;
      job = random_job(4);
      dispatch_job(job, 1'b1);
      for (int column = 0; column < 8; column++) soft_planes[column] = '1;
      @(negedge clk);
      read_start = 1'b1;
      read_tag   = job.tag;
      read_slot  = job.slot;
      read_z256  = 1'b1;
      @(negedge clk);
      read_start = 1'b0;
      for (int column = 0; column < 8; column++) begin
        read_valid  = 1'b1;
        read_column = column_t'(column);
        read_data   = '1;
        @(negedge clk);
      end
      read_valid = 1'b0;
      reset_all();
      check_counts();
      expect_read(CAL_BASE + 16'h010, 32'd0, "CAL_STATUS after a reset in a count");
    end

    // counting goes on after the reset
    count_frames(4, 4, 8);
    check_counts();

    $display(
        "tb_calib: %0d frames counted, %0d dropped, %0d derivations, %0d preset classes, %0d reads",
        frames_counted, frames_dropped, derivations, preset_classes_checked, reads_seen);
    $display("tb_calib: CLEAR %0d times before a frame's addition, %0d after it, %0d within it",
             clears_before, clears_after, clears_in_commit);
    check(frames_counted >= 10 && frames_dropped >= 1 && reads_seen > 0, "too little traffic");
    if (errors == 0) $display("PASS tb_calib");
    else $display("FAIL tb_calib %0d errors", errors);
    $finish;
  end

endmodule
