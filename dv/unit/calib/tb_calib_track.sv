module tb_calib_track;

  import ks_pkg::*;
  import ks_mapper_pkg::*;
  import ks_cal_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  import "DPI-C" function int ks_frame_set_plane_word(
    int handle,
    int replica,
    int plane,
    int word_index,
    int unsigned value
  );

  localparam int WATCHDOG_CYCLES = 6000000;
  localparam int READ_LATENCY = SOFT_READ_LATENCY;
  localparam int INFO_COLUMNS = 8;
  localparam int DEFAULT_COLUMNS = 128;
  localparam int CODE_Z256 = 0;
  localparam int CODE_Z128 = 1;
  localparam int CODE_DEFAULT = 2;
  localparam int TEST_SMALL_Z256 = 'h100;
  localparam int TEST_SMALL_Z128 = 'h000;
  localparam int MODEL_MIN_COUNT = 7;
  localparam int MODEL_SCALE = 8;
  localparam int ANCHOR_UNSET = -1000;
  localparam int SETTLE_POLLS = 400;
  localparam int USED_CLASSES = 8;

  localparam logic [15:0] CAL_CTRL = 16'h4000;
  localparam logic [15:0] CAL_MIN_COUNT = 16'h4004;
  localparam logic [15:0] CAL_SCALE = 16'h4008;
  localparam logic [15:0] CAL_STATUS = 16'h4010;
  localparam logic [15:0] CAL_COUNT_SELECT = 16'h4014;
  localparam logic [15:0] CAL_COUNT = 16'h4018;
  localparam logic [15:0] CAL_FRAMES = 16'h401C;
  localparam logic [15:0] TRACK_CTRL = 16'h4020;
  localparam logic [15:0] TRACK_MIN_COUNT = 16'h4024;
  localparam logic [15:0] TRACK_GAIN = 16'h4028;
  localparam logic [15:0] TRACK_DEAD_BAND = 16'h402C;
  localparam logic [15:0] TRACK_STEP_MAX = 16'h4030;
  localparam logic [15:0] TRACK_LIMIT = 16'h4034;
  localparam logic [15:0] TRACK_MOVES = 16'h4038;
  localparam logic [15:0] TRACK_SELECT = 16'h403C;
  localparam logic [15:0] TRACK_LOW = 16'h4040;
  localparam logic [15:0] TRACK_HIGH = 16'h4044;
  localparam logic [15:0] TRACK_STATE = 16'h4048;
  localparam logic [15:0] TRACK_OFFSET = 16'h4080;
  localparam logic [15:0] UNMAPPED[5] = '{16'h404C, 16'h4050, 16'h4060, 16'h407C, 16'h4100};
  localparam logic [15:0] LLR_LOCK = 16'h2000;
  localparam logic [15:0] LLR_CLASS = 16'h2004;
  localparam logic [15:0] LLR_DATA0 = 16'h2008;
  localparam logic [15:0] LLR_DATA1 = 16'h200C;
  localparam logic [15:0] LLR_SWAP = 16'h2010;
  localparam logic [15:0] LLR_STATUS = 16'h2014;
  localparam logic [15:0] LLR_READ_SELECT = 16'h2020;
  localparam logic [15:0] LLR_READ0 = 16'h2024;
  localparam logic [15:0] LLR_READ1 = 16'h2028;

  typedef enum int {
    LOAD_RANDOM,
    LOAD_HELD,
    LOAD_FREE
  } load_mode_t;

  typedef enum int {
    RESTORE_NONE,
    RESTORE_WRITTEN,
    RESTORE_BAD_TABLE,
    RESTORE_SWAPPED,
    RESTORE_TAKEN
  } restore_t;

  typedef enum int {
    AFTER_NONE,
    AFTER_CLEAR,
    AFTER_ENABLE,
    AFTER_OFFSET,
    AFTER_MIN_COUNT
  } after_verdict_t;

  typedef struct {
    int cycle;
    bit enable;
    int die_class;
    int value;
    bit firmware;
  } change_event_t;

  typedef struct {
    bit enable;
    int die_class;
    int value;
  } firmware_change_t;

  typedef struct {
    int cycle;
    int die_class;
    bit restored;
  } write_event_t;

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
  logic track_valid;
  track_change_t track_change;
  csr_req_t csr_req = '0;
  csr_rsp_t rsp_cal;
  csr_rsp_t rsp_tables;
  csr_rsp_t csr_rsp;
  logic load_busy = 1'b0;
  load_mode_t load_mode = LOAD_RANDOM;
  logic swap_pending;
  class_t watch_class = '0;
  llr_table_t watch_table;
  llr_table_t table_b_unused;

  // soft buffer and frame data
  planes_t soft_planes[DEFAULT_COLUMNS];
  logic [LANES-1:0] decoded[DEFAULT_COLUMNS];
  int frame_columns = INFO_COLUMNS;
  logic read_pipe_valid[READ_LATENCY-1];
  column_t read_pipe_column[READ_LATENCY-1];

  // port logs
  change_event_t changes[$];
  firmware_change_t firmware_due[$];
  write_event_t writes[$];
  int swap_cycles[$];
  int grant_cycles[$];
  int lock_rise_cycles[$];
  restore_t restore_state[DIE_CLASSES];
  logic lock_req_q = 1'b0;
  logic lock_grant_q = 1'b0;
  logic irq_q = 1'b0;
  int mirror_offset[DIE_CLASSES];
  bit mirror_enable = 1'b0;
  int last_request_cycle = 0;
  int last_response_cycle = 0;

  // expected state
  bit claim_expected = 1'b0;
  slot_t claim_slot = '0;
  int release_pulses = 0;
  int irq_pulses = 0;

  // run totals
  int frames_counted = 0;
  int frames_dropped = 0;
  int moves_restored = 0;
  int moves_in_place = 0;
  int moves_cancelled = 0;
  int met_in_cycle = 0;
  int sweep_outcome[string];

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
      .i_class_a       (watch_class),
      .i_class_b       ('0),
      .o_table_a       (watch_table),
      .o_table_b       (table_b_unused)
  );

  assign csr_rsp = rsp_cal | rsp_tables;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_calib_track watchdog at cycle %0d", cycle);
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // soft buffer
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

  // loads that hold a swap back
  always @(negedge clk) begin
    if (!rst_n) load_busy <= 1'b0;
    else if (load_mode == LOAD_HELD) load_busy <= 1'b1;
    else if (load_mode == LOAD_FREE) load_busy <= 1'b0;
    else if ($urandom_range(0, 19) == 0) load_busy <= !load_busy;
  end

  // port monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!track_valid, "change pulse in reset");
      lock_req_q <= 1'b0;
      lock_grant_q <= 1'b0;
      irq_q <= 1'b0;
      for (int c = 0; c < DIE_CLASSES; c++) begin
        restore_state[c] = RESTORE_NONE;
        mirror_offset[c] = 0;
      end
      mirror_enable = 1'b0;
    end else begin
      lock_req_q   <= lock_req;
      lock_grant_q <= lock_grant;
      if (lock_req && !lock_req_q) lock_rise_cycles.push_back(cycle);
      if (lock_grant && !lock_grant_q) grant_cycles.push_back(cycle);
      irq_q <= irq;
      if (irq && !irq_q) irq_pulses++;
      if (release_valid) release_pulses++;

      // restore sequence
      for (int c = 0; c < DIE_CLASSES; c++) begin
        if (restore_state[c] == RESTORE_SWAPPED && !swap_pending) restore_state[c] = RESTORE_TAKEN;
      end
      if (wr_valid) begin
        bit restored;
        restored = wr_table == DEFAULT_TABLE;
        writes.push_back('{cycle, int'(wr_class), restored});
        restore_state[wr_class] = restored ? RESTORE_WRITTEN : RESTORE_BAD_TABLE;
        watch_class <= wr_class;
      end
      if (swap_valid) begin
        swap_cycles.push_back(cycle);
        for (int c = 0; c < DIE_CLASSES; c++) begin
          if (restore_state[c] == RESTORE_WRITTEN) restore_state[c] = RESTORE_SWAPPED;
        end
      end

      if (track_valid) begin
        change_event_t change;
        change.cycle = cycle;
        change.enable = track_change.enable;
        change.die_class = int'(track_change.class_id);
        change.value = int'(track_change.value);
        change.firmware = 1'b0;
        if (firmware_due.size() > 0 && firmware_due[0].enable == change.enable &&
            (change.enable ? firmware_due[0].value == int'(track_change.value[0]) :
             firmware_due[0].die_class == change.die_class && firmware_due[0].value == change.value)) begin
          change.firmware = 1'b1;
          void'(firmware_due.pop_front());
        end else begin
          check(!change.enable, $sformatf(
                "enable change to %0d with no write of TRACK_CTRL", track_change.value[0]));
          check(restore_state[change.die_class] == RESTORE_TAKEN, $sformatf(
                "change of class %0d to %0d before its reset table was written and swapped in (%s)",
                change.die_class,
                change.value,
                restore_state[change.die_class].name()
                ));
          check(!swap_pending, $sformatf(
                "change of class %0d while a swap is pending", change.die_class));
          if (watch_class == track_change.class_id) begin
            check(watch_table == DEFAULT_TABLE, $sformatf(
                  "change of class %0d while its active table is not the reset table",
                  change.die_class
                  ));
          end
          restore_state[change.die_class] = RESTORE_NONE;
        end
        if (change.enable) mirror_enable = track_change.value[0];
        else mirror_offset[change.die_class] = change.value;
        changes.push_back(change);
      end
    end
  end

  task automatic clear_logs();
    changes.delete();
    writes.delete();
    swap_cycles.delete();
    grant_cycles.delete();
    lock_rise_cycles.delete();
    irq_pulses = 0;
    for (int c = 0; c < DIE_CLASSES; c++) restore_state[c] = RESTORE_NONE;
  endtask

  // register access
  task automatic csr_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    csr_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    last_request_cycle = cycle;
    do @(negedge clk); while (!csr_rsp.ack);
    last_response_cycle = cycle;
    rdata = csr_rsp.rdata;
    error = csr_rsp.error;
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

  // a write of TRACK_OFFSET or TRACK_CTRL must pulse by the cycle after its response, so the
  // pulse is awaited here
  task automatic firmware_change(input logic [15:0] addr, input logic [31:0] wdata,
                                 input firmware_change_t change);
    firmware_due.push_back(change);
    csr_write(addr, wdata);
    @(negedge clk);
    check(firmware_due.size() == 0, $sformatf(
          "no change pulse by the cycle after the write of 0x%04h (0x%02h)", addr, change.value[7:0]
          ));
    firmware_due.delete();
  endtask

  task automatic write_offset(input int die_class, input logic [31:0] wdata);
    firmware_change(TRACK_OFFSET + 16'(4 * die_class), wdata,
                    '{1'b0, die_class, signed_byte(wdata[7:0])});
  endtask

  task automatic write_enable(input logic [31:0] wdata);
    firmware_change(TRACK_CTRL, wdata, '{1'b1, 0, int'(wdata[0])});
  endtask

  task automatic write_params(input int min_count, input int gain, input int dead_band,
                              input int step_max, input int limit);
    csr_write(TRACK_MIN_COUNT, min_count);
    csr_write(TRACK_GAIN, gain);
    csr_write(TRACK_DEAD_BAND, dead_band);
    csr_write(TRACK_STEP_MAX, step_max);
    csr_write(TRACK_LIMIT, limit);
    void'(ks_track_params(min_count == 0 ? 1 : min_count, gain, dead_band, step_max, limit));
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    dispatch_valid = 1'b0;
    read_start = 1'b0;
    read_valid = 1'b0;
    crc_valid = 1'b0;
    csr_req = '0;
    firmware_due.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    claim_expected = 1'b0;
    void'(ks_cal_reset());
    void'(ks_track_reset());
    for (int c = 0; c < DIE_CLASSES; c++) void'(ks_llr_table_default(c));
    clear_logs();
  endtask

  function automatic int signed_byte(input logic [7:0] value);
    return int'($signed(value));
  endfunction

  function automatic int record_of(input sense_record_t record);
    return {23'd0, record.level, record.hard};
  endfunction

  // tracking state of every class
  task automatic check_tracking(input string where);
    logic [31:0] word;
    for (int c = 0; c < DIE_CLASSES; c++) begin
      int anchor;
      logic [31:0] state;
      anchor = ks_track_anchor(c);
      state = {
        22'd0,
        ks_track_pending(c) != 0,
        anchor != ANCHOR_UNSET,
        anchor == ANCHOR_UNSET ? 8'd0 : anchor[7:0]
      };
      csr_write(TRACK_SELECT, c);
      expect_read(TRACK_LOW, ks_track_low(c), $sformatf("%s: TRACK_LOW of class %0d", where, c));
      expect_read(TRACK_HIGH, ks_track_high(c), $sformatf("%s: TRACK_HIGH of class %0d", where, c));
      expect_read(TRACK_STATE, state, $sformatf("%s: TRACK_STATE of class %0d", where, c));
      csr_read(TRACK_OFFSET + 16'(4 * c), word);
      check(word == {24'd0, 8'(ks_track_offset(c))}, $sformatf(
            "%s: TRACK_OFFSET%0d reads 0x%08h, expected %0d", where, c, word, ks_track_offset(c)));
      check(mirror_offset[c] == ks_track_offset(c), $sformatf(
            "%s: changes sent for class %0d end at %0d, expected %0d",
            where,
            c,
            mirror_offset[c],
            ks_track_offset(
                c
            )
            ));
    end
    expect_read(TRACK_MOVES, ks_track_moves(), $sformatf("%s: TRACK_MOVES", where));
    csr_read(TRACK_CTRL, word);
    check(mirror_enable == word[0], $sformatf(
          "%s: enable sent %0b, TRACK_CTRL %0b", where, mirror_enable, word[0]));
  endtask

  task automatic check_counts(input string where, input int classes = USED_CLASSES);
    for (int c = 0; c < classes; c++) begin
      for (int bin = 0; bin < BINS; bin++) begin
        csr_write(CAL_COUNT_SELECT, {23'd0, bin[0], bin[3:1], c[4:0]});
        expect_read(CAL_COUNT, ks_cal_count(c, bin / 2, bin % 2), $sformatf(
                    "%s: CAL_COUNT class %0d pattern %0d bit %0d", where, c, bin / 2, bin % 2));
      end
    end
    expect_read(CAL_FRAMES, ks_cal_frames(), $sformatf("%s: CAL_FRAMES", where));
  endtask

  task automatic check_all(input string where, input int classes = USED_CLASSES);
    check_tracking(where);
    check_counts(where, classes);
  endtask

  task automatic check_tables(input string where);
    for (int shadow = 0; shadow < 2; shadow++) begin
      for (int c = 0; c < DIE_CLASSES; c++) begin
        logic [31:0] word[2];
        csr_write(LLR_READ_SELECT, {23'd0, shadow[0], 3'd0, c[4:0]});
        csr_read(LLR_READ0, word[0]);
        csr_read(LLR_READ1, word[1]);
        for (int p = 0; p < PATTERNS; p++) begin
          entry_t entry;
          entry = entry_t'(word[p/4][8*(p%4)+:ENTRY_W]);
          check(int'(entry) == ks_llr_table_get(c, p), $sformatf(
                "%s: %s table of class %0d pattern %0d is %0d, expected %0d",
                where,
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
    end
  endtask

  task automatic take_tables();
    logic [31:0] word;
    int tries;
    tries = 0;
    do begin
      csr_write(LLR_LOCK, 32'h1);
      csr_read(LLR_LOCK, word);
      tries++;
    end while (!word[0] && tries < 500);
    check(word[0], "firmware never got the shadow tables");
  endtask

  task automatic wait_swap_done();
    logic [31:0] word;
    int tries;
    tries = 0;
    do begin
      csr_read(LLR_STATUS, word);
      tries++;
    end while (word[0] && tries < 500);
    check(!word[0], "swap never took effect");
  endtask

  // firmware table other than the default
  task automatic firmware_table(input int die_class);
    llr_table_t entries;
    do begin
      for (int p = 0; p < PATTERNS; p++) entries[p] = entry_t'($urandom_range(0, 126) - 63);
    end while (entries == DEFAULT_TABLE);
    take_tables();
    csr_write(LLR_DATA0, {1'b0, entries[3], 1'b0, entries[2], 1'b0, entries[1], 1'b0, entries[0]});
    csr_write(LLR_DATA1, {1'b0, entries[7], 1'b0, entries[6], 1'b0, entries[5], 1'b0, entries[4]});
    csr_write(LLR_CLASS, die_class);
    csr_write(LLR_SWAP, 32'h1);
    for (int p = 0; p < PATTERNS; p++) void'(ks_llr_table_set(die_class, p, int'(entries[p])));
    wait_swap_done();
  endtask

  // the pattern of each bit is drawn against its decoded bit, so that low_weight / 64 of the
  // bits fall in the band that L counts and high_weight / 64 in the band that H counts
  task automatic build_frame(input bit z256, input int low_weight[REPLICAS],
                             input int high_weight[REPLICAS], output int handle,
                             input bit default_code = 1'b0);
    int code_slot;
    int z;
    code_slot = default_code ? CODE_DEFAULT : z256 ? CODE_Z256 : CODE_Z128;
    z = z256 ? LANES : LANES / 2;
    frame_columns = default_code ? DEFAULT_COLUMNS : INFO_COLUMNS;
    handle = ks_frame_new_data(code_slot, $urandom);
    check(handle >= 0, "model frame");
    for (int bit_index = 0; bit_index < frame_columns * z; bit_index++) begin
      void'(ks_frame_set_llr(handle, bit_index, $urandom_range(0, 1) ? 9 : -9));
    end
    void'(ks_decode(code_slot, handle, 1));

    for (int column = 0; column < frame_columns; column++) begin
      decoded[column] = '0;
      for (int word = 0; word < z / 32; word++) begin
        decoded[column][32*word+:32] = ks_dec_word(handle, column * z / 32 + word);
      end
    end

    // the planes of a new model frame are zero, so its pattern gives the key of each bit
    for (int r = 0; r < REPLICAS; r++) begin
      logic [31:0] words[PLANES];
      for (int column = 0; column < frame_columns; column++) begin
        for (int p = 0; p < PLANES; p++) begin
          for (int word = 0; word < LANES / 32; word++)
          soft_planes[column][r][p][32*word+:32] = $urandom;
        end
        for (int lane = 0; lane < z; lane++) begin
          int   bit_index;
          int   key;
          int   draw;
          int   pattern;
          logic decoded_bit;
          bit_index = column * z + lane;
          key = ks_frame_pattern(handle, r, bit_index) & 1;
          decoded_bit = decoded[column][lane];
          draw = $urandom_range(0, 63);
          if (draw < low_weight[r]) pattern = decoded_bit ? 2 : 5;
          else if (draw < low_weight[r] + high_weight[r]) pattern = decoded_bit ? 4 : 3;
          else begin
            do
            pattern = $urandom_range(0, 7);
            while (pattern == (decoded_bit ? 2 : 5) || pattern == (decoded_bit ? 4 : 3));
          end
          for (int p = 0; p < PLANES; p++) begin
            soft_planes[column][r][p][lane] = pattern[p];
            words[p][bit_index%32] = pattern[p] ^ key[0];
          end
          if (bit_index % 32 == 31) begin
            for (int p = 0; p < PLANES; p++)
            void'(ks_frame_set_plane_word(handle, r, p, bit_index / 32, words[p]));
          end
        end
      end
    end
    for (int bit_index = 0; bit_index < frame_columns * z; bit_index += 7) begin
      for (int r = 0; r < REPLICAS; r++) begin
        int pattern;
        pattern = {
          soft_planes[bit_index/z][r][2][bit_index%z],
          soft_planes[bit_index/z][r][1][bit_index%z],
          soft_planes[bit_index/z][r][0][bit_index%z]
        };
        check(ks_frame_pattern(handle, r, bit_index) == pattern, "model frame pattern");
      end
    end
  endtask

  task automatic dispatch_job(input decode_job_t job, input bit enabled);
    bit claim;
    @(negedge clk);
    claim = enabled && !claim_expected;
    dispatch_valid = 1'b1;
    dispatch = job;
    @(negedge clk);
    dispatch_valid = 1'b0;
    check(hold_valid == claim, $sformatf("hold %0b, expected %0b", hold_valid, claim));
    if (claim) begin
      claim_expected = 1'b1;
      claim_slot = job.slot;
    end
  endtask

  // writeback CRC read
  task automatic read_frame(input decode_job_t job, input bit claimed, input bit good,
                            input bit z256, input after_verdict_t after = AFTER_NONE,
                            input int delay = 0, input logic [31:0] after_value = 0);
    @(negedge clk);
    read_start = 1'b1;
    read_tag   = job.tag;
    read_slot  = job.slot;
    read_z256  = z256;
    @(negedge clk);
    read_start = 1'b0;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    for (int column = 0; column < frame_columns; column++) begin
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
    if (after != AFTER_NONE) begin
      repeat (delay) @(negedge clk);
      if (after == AFTER_CLEAR) csr_write(CAL_CTRL, 32'h5);
      else if (after == AFTER_ENABLE) write_enable(after_value[0]);
      else if (after == AFTER_MIN_COUNT) csr_write(TRACK_MIN_COUNT, after_value);
      else write_offset(int'(after_value[12:8]), signed_byte(after_value[7:0]));
    end
    if (claimed) begin
      logic [31:0] status;
      int waited;
      waited = 0;
      do begin
        csr_read(CAL_STATUS, status);
        waited++;
      end while (status[1] && waited < 100);
      check(!status[1], "claim never ended");
      claim_expected = 1'b0;
    end
  endtask

  // the model counts the frame here only when no register write meets it
  task automatic run_frame(input decode_job_t job, input bit z256, input bit good,
                           input int low_weight[REPLICAS], input int high_weight[REPLICAS],
                           input bit claim = 1'b1, input after_verdict_t after = AFTER_NONE,
                           input int delay = 0, input logic [31:0] after_value = 0,
                           output int handle);
    build_frame(z256, low_weight, high_weight, handle);
    dispatch_job(job, claim);
    read_frame(job, claim, good, z256, after, delay, after_value);
    if (claim && good) frames_counted++;
    else if (claim) frames_dropped++;
    if (after == AFTER_NONE && claim && good) begin
      void'(ks_cal_count_frame_tracked(
          z256 ? CODE_Z256 : CODE_Z128,
          handle,
          job.class_a,
          job.weight_a,
          record_of(
              job.record_a
          ),
          job.class_b,
          job.weight_b,
          record_of(
              job.record_b)
      ));
    end
  endtask

  function automatic decode_job_t make_job(input int class_a, input int class_b, input int weight_a,
                                           input int weight_b, input bit level_a, input int hard_a,
                                           input bit level_b, input int hard_b);
    decode_job_t job;
    job = '0;
    job.tag = tag_t'($urandom);
    job.slot = slot_t'($urandom);
    job.class_a = class_t'(class_a);
    job.class_b = class_t'(class_b);
    job.weight_a = weight_t'(weight_a);
    job.weight_b = weight_t'(weight_b);
    job.record_a = '{level: level_a, hard: offset_t'(hard_a)};
    job.record_b = '{level: level_b, hard: offset_t'(hard_b)};
    return job;
  endfunction

  // T of 0 and no anchor, so that a frame read at 0 with unequal bands makes a move that
  // needs the tables
  task automatic fresh_class(input int die_class);
    write_offset(die_class, 0);
    void'(ks_track_write_offset(die_class, 0));
  endtask

  task automatic class_frame(input int die_class, input int hard, input int low_weight,
                             input int high_weight);
    decode_job_t job;
    int handle;
    int low[REPLICAS];
    int high[REPLICAS];
    low  = '{low_weight, low_weight};
    high = '{high_weight, high_weight};
    job  = make_job(die_class, die_class, 3, 3, 1'b1, hard, 1'b1, hard);
    run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_NONE, 0, 0, handle);
    void'(ks_frame_free(handle));
  endtask

  task automatic read_state(input int die_class, output logic [31:0] state);
    csr_write(TRACK_SELECT, die_class);
    csr_read(TRACK_STATE, state);
  endtask

  // wait for the design's moves
  task automatic wait_moves_done(input string where);
    for (int c = 0; c < DIE_CLASSES; c++) begin
      if (ks_track_pending(c)) begin
        logic [31:0] state;
        int polls;
        polls = 0;
        do begin
          read_state(c, state);
          polls++;
        end while (state[9] && polls < SETTLE_POLLS);
        check(!state[9], $sformatf("%s: move of class %0d never ended", where, c));
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // serve the model's moves
  task automatic serve_moves(input string where, input int taken = -1);
    int expected_class[$];
    int expected_value[$];
    int pulses;
    for (int index = -1; index < DIE_CLASSES; index++) begin
      int c;
      c = index < 0 ? taken : index;
      if (c < 0 || (index >= 0 && c == taken)) continue;
      if (ks_track_pending(c)) begin
        if (ks_track_move(c)) begin
          expected_class.push_back(c);
          expected_value.push_back(ks_track_offset(c));
          void'(ks_llr_table_default(c));
          moves_restored++;
        end else begin
          moves_in_place++;
        end
      end
    end
    pulses = 0;
    foreach (changes[i]) begin
      if (changes[i].firmware) continue;
      if (pulses < expected_class.size()) begin
        check(
            changes[i].die_class == expected_class[pulses] &&
              changes[i].value == expected_value[pulses],
            $sformatf(
            "%s: move %0d changed class %0d to %0d, expected class %0d to %0d",
            where,
            pulses,
            changes[i].die_class,
            changes[i].value,
            expected_class[pulses],
            expected_value[pulses]
            ));
      end
      pulses++;
    end
    check(pulses == expected_class.size(), $sformatf(
          "%s: %0d move changes, expected %0d", where, pulses, expected_class.size()));
    check(writes.size() == expected_class.size(), $sformatf(
          "%s: %0d table writes, expected %0d", where, writes.size(), expected_class.size()));
    foreach (writes[i]) begin
      if (i < expected_class.size()) begin
        check(writes[i].die_class == expected_class[i] && writes[i].restored, $sformatf(
              "%s: write %0d of class %0d (reset table %0b), expected class %0d",
              where,
              i,
              writes[i].die_class,
              writes[i].restored,
              expected_class[i]
              ));
      end
    end
    check(swap_cycles.size() == expected_class.size(), $sformatf(
          "%s: %0d swaps, expected %0d", where, swap_cycles.size(), expected_class.size()));
    check(irq_pulses == 0, $sformatf("%s: a move raised the interrupt", where));
    clear_logs();
  endtask

  task automatic settle(input string where, input int taken = -1);
    wait_moves_done(where);
    serve_moves(where, taken);
    check_all(where);
  endtask

  function automatic int offset_near(input int die_class);
    int anchor;
    anchor = ks_track_anchor(die_class);
    case ($urandom_range(
        0, 5
    ))
      0, 1: return ks_track_offset(die_class);
      2: return anchor == ANCHOR_UNSET ? ks_track_offset(die_class) : anchor;
      3: return ks_track_offset(die_class) + $urandom_range(0, 6) - 3;
      4: return ks_sat8(ks_track_offset(die_class) + $urandom_range(0, 80) - 40);
      default: return $urandom_range(0, 255) - 128;
    endcase
  endfunction

  // random frames
  task automatic random_frames(input int frames, input string name);
    for (int frame = 0; frame < frames; frame++) begin
      decode_job_t job;
      int handle;
      int low[REPLICAS];
      int high[REPLICAS];
      int class_a;
      int class_b;
      bit claim;
      bit good;
      bit z256;
      string where;
      where = $sformatf("%s frame %0d", name, frame);

      if ($urandom_range(0, 7) == 0) begin
        write_params($urandom_range(0, 3) == 0 ? $urandom_range(0, 600) : $urandom_range(800, 4000),
                     $urandom_range(0, 5) == 0 ? $urandom_range(0, 255) : $urandom_range(4, 40),
                     $urandom_range(0, 12), $urandom_range(0, 127), $urandom_range(0, 127));
      end
      if ($urandom_range(0, 9) == 0) begin
        int die_class;
        int value;
        die_class = $urandom_range(0, USED_CLASSES - 1);
        value = $urandom_range(0, 255) - 128;
        write_offset(die_class, value);
        void'(ks_track_write_offset(die_class, value));
      end
      if ($urandom_range(0, 11) == 0) begin
        bit enable;
        enable = $urandom_range(0, 3) != 0;
        write_enable(enable);
        void'(ks_track_enable(enable));
      end
      if ($urandom_range(0, 9) == 0) firmware_table($urandom_range(0, USED_CLASSES - 1));

      class_a = $urandom_range(0, USED_CLASSES - 1);
      class_b = $urandom_range(0, 3) == 0 ? class_a : $urandom_range(0, USED_CLASSES - 1);
      job = make_job(
          class_a,
          class_b,
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 3
          ) != 0,
          offset_near(
              class_a
          ),
          $urandom_range(
              0, 3
          ) != 0,
          offset_near(
              class_b)
      );
      if (job.weight_a == WEIGHT_ZERO && job.weight_b == WEIGHT_ZERO) job.weight_b = WEIGHT_ONE;
      for (int r = 0; r < REPLICAS; r++) begin
        case ($urandom_range(
            0, 5
        ))
          0: begin
            low[r]  = 0;
            high[r] = $urandom_range(4, 24);
          end
          1: begin
            low[r]  = $urandom_range(4, 24);
            high[r] = 0;
          end
          2: begin
            low[r]  = 10;
            high[r] = 10;
          end
          default: begin
            low[r]  = $urandom_range(1, 30);
            high[r] = $urandom_range(1, 30);
          end
        endcase
      end
      claim = $urandom_range(0, 11) != 0;
      good  = $urandom_range(0, 7) != 0;
      z256  = $urandom_range(0, 2) != 0;
      csr_write(CAL_CTRL, {31'd0, claim});
      run_frame(job, z256, good, low, high, claim, AFTER_NONE, 0, 0, handle);
      void'(ks_frame_free(handle));
      settle(where);
    end
  endtask

  task automatic expect_pending(input int die_class, input bit pending, input string where);
    logic [31:0] state;
    read_state(die_class, state);
    check(state[9] == pending, $sformatf(
          "%s: class %0d pending %0b, expected %0b", where, die_class, state[9], pending));
    check(ks_track_pending(die_class) == pending, $sformatf(
          "%s: model has class %0d pending %0b, expected %0b",
          where,
          die_class,
          ks_track_pending(
              die_class
          ),
          pending
          ));
  endtask

  task automatic wait_lock_request(input string where);
    int waited;
    waited = 0;
    while (!lock_req && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(lock_req, $sformatf("%s: no lock request", where));
  endtask

  task automatic wait_swap_request(input string where);
    int waited;
    waited = 0;
    while (swap_cycles.size() == 0 && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(swap_cycles.size() > 0, $sformatf("%s: no swap request", where));
  endtask

  function automatic int move_changes();
    int count;
    count = 0;
    foreach (changes[i]) if (!changes[i].firmware) count++;
    return count;
  endfunction

  function automatic int move_change_cycle();
    foreach (changes[i]) if (!changes[i].firmware) return changes[i].cycle;
    return -1;
  endfunction

  function automatic int firmware_change_cycle();
    foreach (changes[i]) if (changes[i].firmware) return changes[i].cycle;
    return -1;
  endfunction

  task automatic count_outcome(input string name);
    if (sweep_outcome.exists(name)) sweep_outcome[name]++;
    else sweep_outcome[name] = 1;
  endtask

  // a firmware swap held by loads keeps the move from the tables until the sweep point, and
  // loads then hold the move's own swap
  task automatic sweep_offset_at_lock();
    bit written_before;
    written_before = 1'b0;
    for (int delay = -1; delay < 15; delay++) begin
      string where;
      int die_class;
      int value;
      int request;
      int response;
      bit written;
      where = $sformatf("TRACK_OFFSET write %0d cycles after the tables are free", delay);
      die_class = 3 + (delay + 1) % 4;
      value = 100 + delay;
      write_offset(die_class, 0);
      void'(ks_track_write_offset(die_class, 0));
      firmware_table(die_class);
      load_mode = LOAD_HELD;
      take_tables();
      csr_write(LLR_SWAP, 32'h1);
      clear_logs();
      class_frame(die_class, 0, 30, 2);
      expect_pending(die_class, 1'b1, where);
      if (delay < 0) write_offset(die_class, value);
      load_mode = LOAD_FREE;
      while (swap_pending) @(negedge clk);
      load_mode = LOAD_HELD;
      if (delay >= 0) begin
        repeat (delay) @(negedge clk);
        write_offset(die_class, value);
      end
      request  = last_request_cycle;
      response = last_response_cycle;
      repeat (30) @(negedge clk);
      written = writes.size() > 0;
      if (written) begin
        check(writes.size() == 1 && writes[0].die_class == die_class && writes[0].restored,
              $sformatf("%s: the move wrote other than its class's reset table", where));
        check(writes[0].cycle <= response, $sformatf(
              "%s: entries written in cycle %0d, after the write's response in %0d",
              where,
              writes[0].cycle,
              response
              ));
        check(swap_cycles.size() == 1, $sformatf("%s: written entries not swapped", where));
        if (grant_cycles.size() > 0 && grant_cycles[0] < request && writes[0].cycle >= request)
          count_outcome("offset write while the move holds the lock");
        count_outcome("offset write after the move wrote its entries");
      end else begin
        check(swap_cycles.size() == 0, $sformatf("%s: swap without a write", where));
        count_outcome("offset write before the move wrote its entries");
      end
      if (delay < 0)
        check(!written, $sformatf("%s: the move wrote while a swap was pending", where));
      check(
          !(written_before && !written), $sformatf(
          "%s: the move was cancelled before its write at a later write than one it was not", where
          ));
      written_before = written;
      load_mode = LOAD_RANDOM;
      void'(ks_track_write_offset(die_class, value));
      if (written) void'(ks_llr_table_default(die_class));
      moves_cancelled++;
      wait_swap_done();
      repeat (10) @(negedge clk);
      check(!lock_req, $sformatf("%s: lock still requested after the cancel", where));
      check(move_changes() == 0, $sformatf("%s: a cancelled move sent a change", where));
      expect_pending(die_class, 1'b0, where);
      clear_logs();
      check_all(where);
      check_tables(where);
    end
    check(sweep_outcome.exists("offset write before the move wrote its entries"
          ) && sweep_outcome.exists("offset write after the move wrote its entries"),
          "the lock sweep did not reach both outcomes");
  endtask

  // loads hold the move's swap until the sweep point
  task automatic sweep_offset_at_change(input bit other_class);
    bit moved_before;
    moved_before = 1'b0;
    for (int delay = -3; delay < 14; delay++) begin
      string where;
      int die_class;
      int written_class;
      int value;
      int request;
      int response;
      bit moved;
      int move_cycle;
      int firmware_cycle;
      where = $sformatf(
          "TRACK_OFFSET write of %s class %0d cycles after the swap is let go",
          other_class ? "another" : "the moving",
          delay
      );
      die_class = 8 + (delay + 3) % 6;
      written_class = other_class ? die_class + 8 : die_class;
      value = 110 + delay;
      write_offset(die_class, 0);
      void'(ks_track_write_offset(die_class, 0));
      firmware_table(die_class);
      load_mode = LOAD_HELD;
      clear_logs();
      class_frame(die_class, ks_track_offset(die_class), 2, 30);
      expect_pending(die_class, 1'b1, where);
      wait_swap_request(where);
      if (delay < 0) begin
        repeat (-delay) @(negedge clk);
        write_offset(written_class, value);
        load_mode = LOAD_FREE;
      end else begin
        load_mode = LOAD_FREE;
        repeat (delay) @(negedge clk);
        write_offset(written_class, value);
      end
      request  = last_request_cycle;
      response = last_response_cycle;
      repeat (40) @(negedge clk);
      load_mode = LOAD_RANDOM;
      moved = move_changes() > 0;
      move_cycle = move_change_cycle();
      firmware_cycle = firmware_change_cycle();
      check(move_changes() <= 1, $sformatf("%s: %0d move changes", where, move_changes()));
      if (other_class || delay < 0)
        check(moved == other_class, $sformatf(
              "%s: move change %0b, expected %0b", where, moved, other_class));
      if (moved) begin
        check(move_cycle != firmware_cycle, $sformatf(
              "%s: two changes in cycle %0d", where, move_cycle));
        if (!other_class)
          check(move_cycle < firmware_cycle, $sformatf(
                "%s: the move changed its class in cycle %0d, after the write's change in %0d",
                where,
                move_cycle,
                firmware_cycle
                ));
        if (move_cycle == firmware_cycle + 1) met_in_cycle++;
        void'(ks_track_move(die_class));
        moves_restored++;
        count_outcome(
            other_class ? "other class, move completed" : "move completed before the write");
      end else begin
        check(move_cycle < 0, $sformatf("%s: move change without a move", where));
        void'(ks_llr_table_default(die_class));
        moves_cancelled++;
        count_outcome("write cancelled the move after its swap");
      end
      if (!other_class) begin
        check(!(moved_before && !moved), $sformatf(
              "%s: the move completed at an earlier write and not at this one", where));
        moved_before = moved;
      end
      if (moved) void'(ks_llr_table_default(die_class));
      void'(ks_track_write_offset(written_class, value));
      expect_pending(die_class, 1'b0, where);
      clear_logs();
      check_all(where, DIE_CLASSES / 2);
      check_tables(where);
    end
  endtask

  // the first pending class is taken at once, so it moves before lower classes decided later
  task automatic lowest_first();
    int order[4] = '{12, 7, 3, 9};
    decode_job_t job;
    int handle;
    int low[REPLICAS] = '{30, 30};
    int high[REPLICAS] = '{2, 2};
    take_tables();
    clear_logs();
    foreach (order[i]) fresh_class(order[i]);
    fresh_class(16);
    fresh_class(17);
    foreach (order[i]) begin
      class_frame(order[i], 0, 28, 4);
      expect_pending(order[i], 1'b1, "moves behind firmware's lock");
    end
    job = make_job(17, 16, 3, 3, 1'b1, 0, 1'b1, 0);
    run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_NONE, 0, 0, handle);
    void'(ks_frame_free(handle));
    expect_pending(16, 1'b1, "two moves decided together");
    expect_pending(17, 1'b1, "two moves decided together");
    repeat (50) @(negedge clk);
    check(writes.size() == 0 && swap_cycles.size() == 0,
          "a move wrote while firmware held the tables");
    begin
      logic [31:0] status;
      csr_read(CAL_STATUS, status);
      check(status[1:0] == 2'b00, $sformatf(
            "moves behind firmware's lock: CAL_STATUS 0x%08h", status));
    end
    check_all("moves behind firmware's lock", 18);
    csr_write(LLR_LOCK, 32'h0);
    settle("moves after firmware's lock", 12);
    check_tables("moves after firmware's lock");
  endtask

  // the model keeps the old settings until it has served the move
  task automatic settings_after_take();
    string where;
    where = "settings written behind a taken move";
    write_params(600, 20, 2, 20, 64);
    fresh_class(18);
    take_tables();
    clear_logs();
    class_frame(18, 0, 30, 2);
    expect_pending(18, 1'b1, where);
    csr_write(TRACK_GAIN, 4);
    csr_write(TRACK_DEAD_BAND, 0);
    csr_write(TRACK_STEP_MAX, 3);
    csr_write(TRACK_LIMIT, 10);
    csr_write(LLR_LOCK, 32'h0);
    settle(where);
    void'(ks_track_params(600, 4, 0, 3, 10));
  endtask

  // moves in place
  task automatic move_in_place();
    int in_place_before;
    write_params(600, 16, 8, 16, 64);
    for (int round = 0; round < 3; round++) begin
      int die_class;
      die_class = 2 + round;
      write_offset(die_class, 0);
      void'(ks_track_write_offset(die_class, 0));
      clear_logs();
      in_place_before = moves_in_place;
      class_frame(die_class, ks_track_offset(die_class), 12, 12);
      wait_moves_done("move in place");
      check(writes.size() == 0 && swap_cycles.size() == 0 && changes.size() == 0,
            "a move in place wrote the tables or sent a change");
      serve_moves("move in place");
      check(moves_in_place == in_place_before + 1, "the balanced frame gave no move in place");
      check_all("move in place");
    end
  endtask

  // offset write before the lock
  task automatic offset_before_lock();
    int die_class;
    die_class = 5;
    fresh_class(die_class);
    firmware_table(die_class);
    take_tables();
    clear_logs();
    class_frame(die_class, 0, 30, 0);
    expect_pending(die_class, 1'b1, "offset write before the lock");
    write_offset(die_class, -77);
    void'(ks_track_write_offset(die_class, -77));
    moves_cancelled++;
    expect_pending(die_class, 1'b0, "offset write before the lock");
    csr_write(LLR_LOCK, 32'h0);
    repeat (100) @(negedge clk);
    check(!lock_req, "lock still requested after a cancel");
    check(writes.size() == 0 && swap_cycles.size() == 0 && move_changes() == 0,
          "a move cancelled before the lock wrote, swapped or changed T");
    clear_logs();
    check_all("offset write before the lock");
    check_tables("offset write before the lock");
  endtask

  // disable with moves pending
  task automatic disable_with_moves();
    string where;
    where = "TRACK_CTRL disable with moves pending";
    write_offset(1, 6);
    void'(ks_track_write_offset(1, 6));
    write_offset(2, -7);
    void'(ks_track_write_offset(2, -7));
    firmware_table(1);
    firmware_table(2);
    take_tables();
    clear_logs();
    class_frame(1, 6, 30, 3);
    class_frame(2, -7, 3, 30);
    expect_pending(1, 1'b1, where);
    expect_pending(2, 1'b1, where);
    load_mode = LOAD_HELD;
    csr_write(LLR_LOCK, 32'h0);
    wait_swap_request(where);
    write_enable(1'b0);
    void'(ks_track_enable(0));
    void'(ks_llr_table_default(1));
    moves_cancelled += 2;
    load_mode = LOAD_RANDOM;
    wait_swap_done();
    repeat (100) @(negedge clk);
    check(writes.size() == 1 && writes[0].die_class == 1, $sformatf(
          "%s: %0d writes, expected the one of class 1 before the write", where, writes.size()));
    check(swap_cycles.size() == 1 && move_changes() == 0, $sformatf(
          "%s: %0d swaps and %0d move changes, expected 1 and 0",
          where,
          swap_cycles.size(),
          move_changes()
          ));
    clear_logs();
    check_all(where);
    check_tables(where);

    // tracking disabled
    for (int frame = 0; frame < 3; frame++) begin
      decode_job_t job;
      int handle;
      int low[REPLICAS] = '{20, 5};
      int high[REPLICAS] = '{5, 20};
      job = make_job(1, 2, 2, 3, frame == 0, 6 + frame, 1'b0, -7);
      run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_NONE, 0, 0, handle);
      void'(ks_frame_free(handle));
      settle("frames with tracking disabled");
    end
  endtask

  // CLEAR with moves pending
  task automatic clear_with_moves();
    string where;
    where = "CLEAR with moves pending";
    write_enable(1'b1);
    void'(ks_track_enable(1));
    fresh_class(4);
    fresh_class(6);
    firmware_table(4);
    take_tables();
    clear_logs();
    class_frame(4, 0, 30, 1);
    class_frame(6, 0, 30, 1);
    load_mode = LOAD_HELD;
    csr_write(LLR_LOCK, 32'h0);
    wait_swap_request(where);
    csr_write(CAL_CTRL, 32'h5);
    void'(ks_cal_clear());
    void'(ks_track_clear());
    void'(ks_llr_table_default(4));
    moves_cancelled += 2;
    load_mode = LOAD_RANDOM;
    wait_swap_done();
    repeat (100) @(negedge clk);
    check(writes.size() == 1 && swap_cycles.size() == 1 && move_changes() == 0, $sformatf(
          "%s: %0d writes, %0d swaps, %0d move changes, expected 1, 1, 0",
          where,
          writes.size(),
          swap_cycles.size(),
          move_changes()
          ));
    clear_logs();
    check_all(where);
    check_tables(where);
  endtask

  // CLEAR at the addition
  task automatic sweep_clear_at_addition();
    for (int delay = 0; delay < 24; delay++) begin
      string where;
      decode_job_t job;
      int handle;
      int low[REPLICAS] = '{28, 28};
      int high[REPLICAS] = '{2, 2};
      logic [31:0] frames;
      where = $sformatf("CLEAR %0d cycles after the verdict", delay);
      csr_write(CAL_CTRL, 32'h5);
      void'(ks_cal_clear());
      void'(ks_track_clear());
      fresh_class(10 + delay % 3);
      take_tables();
      clear_logs();
      job = make_job(10 + delay % 3, 10 + delay % 3, 2, 1, 1'b1, 0, 1'b1, 0);
      run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_CLEAR, delay, 0, handle);
      csr_read(CAL_FRAMES, frames);
      check(frames <= 1, $sformatf("%s: CAL_FRAMES %0d", where, frames));
      if (frames == 1) begin
        count_outcome("CLEAR before the addition");
        void'(ks_cal_count_frame_tracked(
            CODE_Z256,
            handle,
            job.class_a,
            job.weight_a,
            record_of(
                job.record_a
            ),
            job.class_b,
            job.weight_b,
            record_of(
                job.record_b)
        ));
      end else begin
        count_outcome("CLEAR after the addition");
      end
      void'(ks_frame_free(handle));
      check_all(where, 16);
      csr_write(LLR_LOCK, 32'h0);
      settle(where);
    end
    check(sweep_outcome.exists("CLEAR before the addition") && sweep_outcome.exists(
          "CLEAR after the addition"), "the CLEAR sweep did not reach both outcomes");
  endtask

  // the read is level at T, so both pattern rules count it and the tracking counts tell the
  // outcome
  task automatic sweep_enable_at_addition();
    write_params(24'hFFFFFF, 16, 2, 16, 64);
    for (int delay = 0; delay < 24; delay++) begin
      string where;
      decode_job_t job;
      int handle;
      int low[REPLICAS] = '{10, 12};
      int high[REPLICAS] = '{14, 9};
      logic [31:0] state;
      bit added;
      where = $sformatf("tracking enabled %0d cycles after the verdict", delay);
      write_enable(1'b0);
      void'(ks_track_enable(0));
      csr_write(CAL_CTRL, 32'h5);
      void'(ks_cal_clear());
      void'(ks_track_clear());
      job = make_job(20, 21, 3, 2, 1'b1, ks_track_offset(20), 1'b1, ks_track_offset(21));
      run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_ENABLE, delay, 1, handle);
      read_state(20, state);
      added = state[8];
      if (added) begin
        void'(ks_track_enable(1));
        count_outcome("enable before the addition");
      end
      void'(ks_cal_count_frame_tracked(
          CODE_Z256,
          handle,
          job.class_a,
          job.weight_a,
          record_of(
              job.record_a
          ),
          job.class_b,
          job.weight_b,
          record_of(
              job.record_b)
      ));
      if (!added) begin
        void'(ks_track_enable(1));
        count_outcome("enable after the addition");
      end
      void'(ks_frame_free(handle));
      clear_logs();
      check_tracking(where);
      check_counts(where, 24);
    end
    check(sweep_outcome.exists("enable before the addition") && sweep_outcome.exists(
          "enable after the addition"), "the enable sweep did not reach both outcomes");
  endtask

  // T is rewritten with its own value, so only the tracking counts tell the outcome
  task automatic sweep_offset_at_addition();
    write_params(1200, 16, 2, 16, 64);
    for (int delay = 0; delay < 24; delay++) begin
      string where;
      decode_job_t job;
      int handle;
      int die_class;
      int low[REPLICAS] = '{26, 24};
      int high[REPLICAS] = '{3, 2};
      logic [31:0] state;
      bit added;
      where = $sformatf("TRACK_OFFSET rewritten %0d cycles after the verdict", delay);
      die_class = 22 + delay % 3;
      fresh_class(die_class);
      take_tables();
      clear_logs();
      job = make_job(
          die_class,
          die_class,
          1,
          2,
          1'b1,
          ks_track_offset(
              die_class
          ),
          1'b1,
          ks_track_offset(
              die_class)
      );
      run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_OFFSET, delay, {
                19'd0, die_class[4:0], 8'(ks_track_offset(die_class))}, handle);
      read_state(die_class, state);
      added = state[8];
      if (added) begin
        void'(ks_track_write_offset(die_class, ks_track_offset(die_class)));
        count_outcome("offset write before the addition");
      end
      void'(ks_cal_count_frame_tracked(
          CODE_Z256,
          handle,
          job.class_a,
          job.weight_a,
          record_of(
              job.record_a
          ),
          job.class_b,
          job.weight_b,
          record_of(
              job.record_b)
      ));
      if (!added) begin
        void'(ks_track_write_offset(die_class, ks_track_offset(die_class)));
        count_outcome("offset write with or after the addition");
      end
      void'(ks_frame_free(handle));
      check_tracking(where);
      check_counts(where, 32);
      csr_write(LLR_LOCK, 32'h0);
      settle(where);
    end
    check(sweep_outcome.exists("offset write before the addition") && sweep_outcome.exists(
          "offset write with or after the addition"),
          "the TRACK_OFFSET sweep did not reach both outcomes");
  endtask

  // TRACK_MIN_COUNT lowered at each of the cycles after the verdict of a frame that reaches
  // only the lower value, with firmware holding the tables
  task automatic sweep_min_count_at_addition();
    write_params(24'hFFFFFF, 20, 2, 20, 64);
    for (int delay = 0; delay < 24; delay++) begin
      string where;
      decode_job_t job;
      int handle;
      int die_class;
      int low[REPLICAS] = '{28, 26};
      int high[REPLICAS] = '{2, 3};
      logic [31:0] state;
      where = $sformatf("TRACK_MIN_COUNT lowered %0d cycles after the verdict", delay);
      die_class = 27 + delay % 3;
      fresh_class(die_class);
      csr_write(TRACK_MIN_COUNT, 24'hFFFFFF);
      void'(ks_track_params(24'hFFFFFF, 20, 2, 20, 64));
      take_tables();
      clear_logs();
      job = make_job(die_class, die_class, 3, 2, 1'b1, 0, 1'b1, 0);
      run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_MIN_COUNT, delay, 1000, handle);
      read_state(die_class, state);
      if (state[9]) begin
        void'(ks_track_params(1000, 20, 2, 20, 64));
        count_outcome("TRACK_MIN_COUNT write before the decision");
      end
      void'(ks_cal_count_frame_tracked(
          CODE_Z256,
          handle,
          job.class_a,
          job.weight_a,
          record_of(
              job.record_a
          ),
          job.class_b,
          job.weight_b,
          record_of(
              job.record_b)
      ));
      if (!state[9]) begin
        void'(ks_track_params(1000, 20, 2, 20, 64));
        count_outcome("TRACK_MIN_COUNT write after the decision");
      end
      void'(ks_frame_free(handle));
      check_tracking(where);
      check_counts(where, 32);
      csr_write(LLR_LOCK, 32'h0);
      settle(where);
    end
    check(sweep_outcome.exists("TRACK_MIN_COUNT write before the decision") && sweep_outcome.exists(
          "TRACK_MIN_COUNT write after the decision"),
          "the TRACK_MIN_COUNT sweep did not reach both outcomes");
  endtask

  // One frame of the default code, read 256 times with every information bit in the band that
  // L counts, takes L of one class from 0 to its saturation in the last frame.
  task automatic saturate_low();
    string where;
    decode_job_t job;
    int handle;
    int low[REPLICAS] = '{64, 64};
    int high[REPLICAS] = '{0, 0};
    where = "L saturated";
    write_params(24'hFFFFFF, 16, 2, 16, 64);
    fresh_class(26);
    build_frame(1'b1, low, high, handle, 1'b1);
    take_tables();
    clear_logs();
    for (int frame = 0; frame < 256; frame++) begin
      job = make_job(26, 26, 3, 1, 1'b1, 0, 1'b1, 0);
      dispatch_job(job, 1'b1);
      read_frame(job, 1'b1, 1'b1, 1'b1);
      frames_counted++;
      void'(ks_cal_count_frame_tracked(
          CODE_DEFAULT,
          handle,
          job.class_a,
          job.weight_a,
          record_of(
              job.record_a
          ),
          job.class_b,
          job.weight_b,
          record_of(
              job.record_b)
      ));
      if (frame % 64 == 63 || frame == 254) begin
        check_tracking($sformatf("%s, frame %0d", where, frame));
        expect_pending(26, frame == 255, where);
      end
    end
    check(ks_track_low(26) == 24'hFFFFFF, "model: L of class 26 not saturated");
    void'(ks_frame_free(handle));
    frame_columns = INFO_COLUMNS;
    check_all(where, 32);
    csr_write(LLR_LOCK, 32'h0);
    settle(where);
  endtask

  task automatic wait_derivation_done();
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      csr_read(CAL_STATUS, status);
      tries++;
    end while (status[0] && tries < 3000);
    check(!status[0], "derivation never ended");
    wait_swap_done();
  endtask

  // derivation behind a move
  task automatic derivation_behind_move();
    string where;
    logic [31:0] word;
    int move_swap;
    where = "derivation behind a move";
    csr_write(CAL_CTRL, 32'h5);
    void'(ks_cal_clear());
    void'(ks_track_clear());
    write_params(1500, 24, 2, 20, 64);
    csr_write(CAL_MIN_COUNT, 64);
    csr_write(CAL_SCALE, 6);
    for (int die_class = 0; die_class < 4; die_class++) begin
      decode_job_t job;
      int handle;
      int low[REPLICAS] = '{6, 6};
      int high[REPLICAS] = '{6, 6};
      job = make_job(
          die_class,
          die_class,
          3,
          3,
          1'b1,
          ks_track_offset(
              die_class
          ),
          1'b1,
          ks_track_offset(
              die_class)
      );
      run_frame(job, 1'b1, 1'b1, low, high, 1'b1, AFTER_NONE, 0, 0, handle);
      void'(ks_frame_free(handle));
    end
    settle(where);
    fresh_class(14);
    firmware_table(14);
    load_mode = LOAD_HELD;
    clear_logs();
    // read level away from T, so the class gathers L and H but no pattern counts
    class_frame(14, 9, 30, 2);
    wait_swap_request(where);
    move_swap = swap_cycles.size() > 0 ? swap_cycles[0] : 0;
    csr_write(CAL_CTRL, 32'h3);
    repeat (40) @(negedge clk);
    csr_read(CAL_STATUS, word);
    check(word[0], $sformatf("%s: BUSY not set", where));
    csr_read(LLR_STATUS, word);
    check(word[0] && !word[1], $sformatf(
          "%s: LLR_STATUS 0x%0h, expected the swap pending only", where, word));
    check(writes.size() == 1, $sformatf("%s: derivation wrote before the move's swap", where));
    load_mode = LOAD_RANDOM;
    wait_derivation_done();
    repeat (20) @(negedge clk);
    foreach (writes[i]) begin
      if (i > 0)
        check(writes[i].cycle > move_change_cycle() && move_change_cycle() > move_swap, $sformatf(
              "%s: derivation wrote in cycle %0d, move changed T in %0d",
              where,
              writes[i].cycle,
              move_change_cycle()
              ));
    end
    check(writes.size() > 1, $sformatf("%s: the derivation wrote no class", where));
    check(swap_cycles.size() == 2, $sformatf("%s: %0d swaps, expected 2", where, swap_cycles.size()
          ));
    check(move_changes() == 1, $sformatf("%s: %0d move changes", where, move_changes()));
    check(ks_track_move(14) == 1, "model: move of class 14 kept T");
    moves_restored++;
    void'(ks_llr_table_default(14));
    void'(ks_reg_set(MODEL_MIN_COUNT, 64));
    void'(ks_reg_set(MODEL_SCALE, 6));
    void'(ks_cal_derive());
    clear_logs();
    check_all(where, 16);
    check_tables(where);
  endtask

  // move behind a derivation
  task automatic move_behind_derivation();
    string where;
    int derivation_swap;
    where = "move behind a derivation";
    fresh_class(15);
    firmware_table(15);
    take_tables();
    clear_logs();
    csr_write(CAL_CTRL, 32'h3);
    class_frame(15, 0, 30, 3);
    expect_pending(15, 1'b1, where);
    repeat (50) @(negedge clk);
    check(writes.size() == 0, $sformatf("%s: written while firmware holds the tables", where));
    csr_write(LLR_LOCK, 32'h0);
    wait_derivation_done();
    wait_moves_done(where);
    check(swap_cycles.size() == 2, $sformatf("%s: %0d swaps, expected 2", where, swap_cycles.size()
          ));
    if (swap_cycles.size() == 2 && writes.size() > 0) begin
      derivation_swap = swap_cycles[0];
      check(
          writes[writes.size()-1].die_class == 15 && writes[writes.size()-1].restored &&
            writes[writes.size()-1].cycle > derivation_swap,
          $sformatf("%s: the move's write did not follow the derivation's swap", where));
    end
    void'(ks_reg_set(MODEL_MIN_COUNT, 64));
    void'(ks_reg_set(MODEL_SCALE, 6));
    void'(ks_cal_derive());
    check(ks_track_move(15) == 1, "model: move of class 15 kept T");
    moves_restored++;
    void'(ks_llr_table_default(15));
    clear_logs();
    check_all(where, 16);
    check_tables(where);
  endtask

  // reset during a move
  task automatic reset_during_move();
    string where;
    where = "reset during a move";
    fresh_class(7);
    firmware_table(7);
    load_mode = LOAD_HELD;
    clear_logs();
    class_frame(7, 0, 30, 1);
    wait_swap_request(where);
    repeat ($urandom_range(0, 6)) @(negedge clk);
    load_mode = LOAD_RANDOM;
    reset_all();
    repeat (200) @(negedge clk);
    check(writes.size() == 0 && swap_cycles.size() == 0 && changes.size() == 0, $sformatf(
          "%s: traffic after reset", where));
    check(!lock_req, $sformatf("%s: lock requested after reset", where));
    check_all(where, DIE_CLASSES);
    check_tables(where);
  endtask

  // A reset that falls in the access window of a TRACK_OFFSET write, at each cycle of it, so
  // that one of them meets the change pulse. No pulse may leave in reset, and the table is back
  // at its reset values after it.
  task automatic reset_at_change();
    for (int delay = 0; delay < 6; delay++) begin
      firmware_due.push_back('{1'b0, 5, 17});
      @(negedge clk);
      csr_req = '{valid: 1'b1, write: 1'b1, addr: TRACK_OFFSET + 16'(4 * 5), wdata: 32'h0000_0011};
      repeat (delay) begin
        @(negedge clk);
        if (csr_rsp.ack) csr_req = '0;
      end
      reset_all();
      repeat (4) @(negedge clk);
      check(changes.size() == 0, $sformatf("change pulse after a reset %0d cycles into a write",
                                           delay));
      check_tracking($sformatf("reset %0d cycles into a write of TRACK_OFFSET", delay));
    end
  endtask

  // register map
  task automatic register_map();
    logic [31:0] rdata;
    bit error;
    expect_read(TRACK_CTRL, 0, "TRACK_CTRL");
    expect_read(TRACK_MIN_COUNT, 4096, "TRACK_MIN_COUNT");
    expect_read(TRACK_GAIN, 16, "TRACK_GAIN");
    expect_read(TRACK_DEAD_BAND, 2, "TRACK_DEAD_BAND");
    expect_read(TRACK_STEP_MAX, 16, "TRACK_STEP_MAX");
    expect_read(TRACK_LIMIT, 64, "TRACK_LIMIT");
    expect_read(TRACK_MOVES, 0, "TRACK_MOVES");
    expect_read(TRACK_SELECT, 0, "TRACK_SELECT");
    check_tracking("after reset");
    foreach (UNMAPPED[i]) begin
      logic [15:0] addr;
      addr = UNMAPPED[i];
      csr_access(1'b0, addr, '0, rdata, error);
      check(error && rdata == 0, $sformatf("read of unmapped 0x%04h", addr));
      csr_access(1'b1, addr, 32'h1, rdata, error);
      check(error, $sformatf("write of unmapped 0x%04h", addr));
    end

    // widths and read-only registers
    csr_write(TRACK_MIN_COUNT, 32'hFFFF_FFFF);
    expect_read(TRACK_MIN_COUNT, 32'h00FF_FFFF, "TRACK_MIN_COUNT width");
    csr_write(TRACK_MIN_COUNT, 0);
    expect_read(TRACK_MIN_COUNT, 1, "TRACK_MIN_COUNT written 0");
    csr_write(TRACK_GAIN, 32'hFFFF_FFFF);
    expect_read(TRACK_GAIN, 32'hFF, "TRACK_GAIN width");
    csr_write(TRACK_DEAD_BAND, 32'hFFFF_FFFF);
    expect_read(TRACK_DEAD_BAND, 32'hFF, "TRACK_DEAD_BAND width");
    csr_write(TRACK_STEP_MAX, 32'hFFFF_FFFF);
    expect_read(TRACK_STEP_MAX, 32'h7F, "TRACK_STEP_MAX width");
    csr_write(TRACK_LIMIT, 32'hFFFF_FFFF);
    expect_read(TRACK_LIMIT, 32'h7F, "TRACK_LIMIT width");
    csr_write(TRACK_SELECT, 32'hFFFF_FFFF);
    expect_read(TRACK_SELECT, 32'h1F, "TRACK_SELECT width");
    csr_write(TRACK_MOVES, 32'h1234);
    csr_write(TRACK_LOW, 32'h1234);
    csr_write(TRACK_HIGH, 32'h1234);
    csr_write(TRACK_STATE, 32'h3FF);
    expect_read(TRACK_MOVES, 0, "TRACK_MOVES after a write");
    write_enable(32'hFFFF_FFFF);
    void'(ks_track_enable(1));
    csr_read(TRACK_CTRL, rdata);
    check(rdata == 1, "TRACK_CTRL reads ENABLE only");
    write_offset(31, -128);
    void'(ks_track_write_offset(31, -128));
    write_offset(31, 32'hFFFF_FF7F);
    void'(ks_track_write_offset(31, 127));
    write_offset(30, 32'h0000_01FF);
    void'(ks_track_write_offset(30, -1));
    write_offset(0, 0);
    void'(ks_track_write_offset(0, 0));
    write_enable(1'b0);
    void'(ks_track_enable(0));
    write_params(4096, 16, 2, 16, 64);
    check_tracking("register widths");
  endtask

  initial begin
    check(ks_code_make_test(CODE_Z256, TEST_SMALL_Z256, 1) >= 0, "test code at Z of 256");
    check(ks_code_make_test(CODE_Z128, TEST_SMALL_Z128, 1) >= 0, "test code at Z of 128");
    check(ks_code_load_default(CODE_DEFAULT) >= 0, "default code");
    reset_all();
    register_map();

    // release 1.0's rule, then tracking with random settings
    csr_write(CAL_CTRL, 32'h1);
    write_params(1200, 16, 2, 16, 64);
    random_frames(6, "disabled");
    write_enable(1'b1);
    void'(ks_track_enable(1));
    for (int c = 0; c < USED_CLASSES; c++) firmware_table(c);
    random_frames(40, "random");

    // moves in place, and moves behind firmware's lock
    csr_write(CAL_CTRL, 32'h1);
    write_enable(1'b1);
    void'(ks_track_enable(1));
    move_in_place();
    write_params(600, 20, 2, 20, 64);
    lowest_first();
    settings_after_take();
    write_params(600, 20, 2, 20, 64);

    // firmware writes of T meeting a move
    offset_before_lock();
    sweep_offset_at_lock();
    sweep_offset_at_change(1'b0);
    sweep_offset_at_change(1'b1);

    // disable, CLEAR and enable meeting moves and additions
    disable_with_moves();
    clear_with_moves();
    sweep_clear_at_addition();
    sweep_enable_at_addition();
    write_enable(1'b1);
    void'(ks_track_enable(1));
    sweep_offset_at_addition();
    sweep_min_count_at_addition();
    saturate_low();

    // derivations and moves
    write_enable(1'b1);
    void'(ks_track_enable(1));
    derivation_behind_move();
    move_behind_derivation();

    // reset during a move and a new start
    write_params(600, 20, 2, 20, 64);
    reset_during_move();
    reset_at_change();
    csr_write(CAL_CTRL, 32'h1);
    write_params(1500, 16, 2, 16, 40);
    write_enable(1'b1);
    void'(ks_track_enable(1));
    random_frames(12, "after reset");
    check_all("end", DIE_CLASSES);
    check_tables("end");

    $display(
        "tb_calib_track: %0d frames counted, %0d dropped, %0d moves restored, %0d in place, %0d cancelled",
        frames_counted, frames_dropped, moves_restored, moves_in_place, moves_cancelled);
    $display("tb_calib_track: a move's change one cycle behind a firmware change %0d times",
             met_in_cycle);
    foreach (sweep_outcome[name]) $display("tb_calib_track: %s: %0d", name, sweep_outcome[name]);
    check(moves_restored >= 10 && moves_in_place >= 3 && frames_dropped >= 1, "too little traffic");
    if (errors == 0) $display("PASS tb_calib_track");
    else $display("FAIL tb_calib_track %0d errors", errors);
    $finish;
  end

endmodule
