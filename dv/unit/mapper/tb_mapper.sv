module tb_mapper;

  import ks_pkg::*;
  import ks_mapper_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam logic [15:0] BASE = 16'h2000;

  typedef enum int {
    DATA_RANDOM,
    DATA_ONES,
    DATA_ZEROS,
    DATA_UNKNOWN
  } data_mode_e;

  typedef struct {
    load_cmd_t  command;
    llr_table_t table_a;
    llr_table_t table_b;
    int         written;
    int         accepted_at;
  } load_record_t;

  typedef struct {
    int due;
    slot_t slot;
    column_t column;
  } read_record_t;

  typedef logic [REPLICAS-1:0][PLANES-1:0][LANES-1:0] planes_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  // dut ports
  logic load_valid;
  logic load_ready;
  load_cmd_t load;
  logic load_rd_valid;
  logic load_rd_ready;
  slot_t load_rd_slot;
  column_t load_rd_column;
  logic load_rd_data_valid;
  logic [LANES-1:0] load_rd_data[REPLICAS][PLANES];
  logic core_wr_valid;
  core_t core_wr_core;
  logic core_wr_buffer;
  column_t core_wr_column;
  logic [LANES*LLR_W-1:0] core_wr_llr;
  logic load_end_valid;
  slot_t load_end_slot;
  core_t load_end_core;
  logic load_end_buffer;
  logic cal_lock_req;
  logic cal_lock_grant;
  logic cal_wr_valid;
  class_t cal_wr_class;
  llr_table_t cal_wr_table;
  logic cal_swap_valid;
  csr_req_t csr_req;
  csr_rsp_t csr_rsp;

  // reference state of the tables
  llr_table_t model_active[DIE_CLASSES];
  llr_table_t model_shadow[DIE_CLASSES];
  logic [DIE_CLASSES-1:0] model_dirty;
  llr_table_t model_staging;

  // traffic state
  load_record_t loads[$];
  read_record_t reads[$];
  planes_t returned[$];
  data_mode_e slot_mode[SLOTS_MAX];
  logic [REPLICAS-1:0] slot_unknown[SLOTS_MAX] = '{default: '0};
  int read_ready_percent = 100;
  int read_latency_max = 0;
  int loads_done = 0;
  int columns_checked = 0;
  int weight_pairs_seen[16];
  int fastest_load = 1 << 30;

  ks_mapper dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_load_valid        (load_valid),
      .o_load_ready        (load_ready),
      .i_load              (load),
      .o_load_rd_valid     (load_rd_valid),
      .i_load_rd_ready     (load_rd_ready),
      .o_load_rd_slot      (load_rd_slot),
      .o_load_rd_column    (load_rd_column),
      .i_load_rd_data_valid(load_rd_data_valid),
      .i_rd_data           (load_rd_data),
      .o_core_wr_valid     (core_wr_valid),
      .o_core_wr_core      (core_wr_core),
      .o_core_wr_buffer    (core_wr_buffer),
      .o_core_wr_column    (core_wr_column),
      .o_core_wr_llr       (core_wr_llr),
      .o_load_end_valid    (load_end_valid),
      .o_load_end_slot     (load_end_slot),
      .o_load_end_core     (load_end_core),
      .o_load_end_buffer   (load_end_buffer),
      .i_cal_lock_req      (cal_lock_req),
      .o_cal_lock_grant    (cal_lock_grant),
      .i_cal_wr_valid      (cal_wr_valid),
      .i_cal_wr_class      (cal_wr_class),
      .i_cal_wr_table      (cal_wr_table),
      .i_cal_swap_valid    (cal_swap_valid),
      .i_csr_req           (csr_req),
      .o_csr_rsp           (csr_rsp)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_mapper watchdog at cycle %0d", cycle);
  end

  // helpers
  function automatic int min_of(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic llr_table_t default_table();
    llr_table_t entries;
    for (int p = 0; p < PATTERNS; p++) entries[p] = entry_t'(ks_llr_default_entry(p));
    return entries;
  endfunction

  function automatic llr_table_t random_table();
    llr_table_t entries;
    for (int p = 0; p < PATTERNS; p++) begin
      case ($urandom_range(
          7
      ))
        0: entries[p] = -7'sd64;
        1: entries[p] = 7'sd63;
        default: entries[p] = entry_t'($urandom_range(127));
      endcase
    end
    return entries;
  endfunction

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  task automatic model_reset();
    for (int c = 0; c < DIE_CLASSES; c++) begin
      model_active[c] = default_table();
      model_shadow[c] = default_table();
    end
    model_dirty   = '0;
    model_staging = '0;
  endtask

  task automatic model_swap();
    for (int c = 0; c < DIE_CLASSES; c++) begin
      if (model_dirty[c]) model_active[c] = model_shadow[c];
    end
    model_dirty = '0;
  endtask

  // register access on the internal bus
  task automatic csr_access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    csr_req.valid = 1'b1;
    csr_req.write = write;
    csr_req.addr  = BASE | 16'(offset);
    csr_req.wdata = wdata;
    do @(posedge clk); while (!csr_rsp.ack);
    rdata = csr_rsp.rdata;
    error = csr_rsp.error;
    @(negedge clk);
    csr_req = '0;
  endtask

  task automatic csr_write(input logic [11:0] offset, input logic [31:0] wdata,
                           input bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    csr_access(1'b1, offset, wdata, rdata, error);
    check(error == expect_error, $sformatf(
          "write 0x%03h: error %0b, expected %0b", offset, error, expect_error));
  endtask

  task automatic csr_read(input logic [11:0] offset, output logic [31:0] rdata,
                          input bit expect_error = 1'b0);
    bit error;
    csr_access(1'b0, offset, '0, rdata, error);
    check(error == expect_error, $sformatf(
          "read 0x%03h: error %0b, expected %0b", offset, error, expect_error));
  endtask

  task automatic write_class(input int die_class, input llr_table_t entries);
    logic [31:0] word0;
    logic [31:0] word1;
    word0 = '0;
    word1 = '0;
    for (int e = 0; e < 4; e++) begin
      word0[8*e+:7] = entries[e];
      word1[8*e+:7] = entries[4+e];
    end
    csr_write(12'h008, word0);
    csr_write(12'h00C, word1);
    csr_write(12'h004, 32'(die_class));
  endtask

  task automatic check_class(input int die_class, input bit shadow, input llr_table_t expected);
    logic [31:0] word0;
    logic [31:0] word1;
    llr_table_t got;
    csr_write(12'h020, 32'(die_class) | (32'(shadow) << 8));
    csr_read(12'h024, word0);
    csr_read(12'h028, word1);
    for (int e = 0; e < 4; e++) begin
      got[e]   = word0[8*e+:7];
      got[4+e] = word1[8*e+:7];
    end
    check(
        got == expected && (word0 & 32'h80808080) == 0 && (word1 & 32'h80808080) == 0, $sformatf(
        "class %0d %s table %h, expected %h", die_class, shadow ? "shadow" : "active", got, expected
        ));
  endtask

  task automatic check_all_classes();
    for (int c = 0; c < DIE_CLASSES; c++) begin
      check_class(c, 1'b0, model_active[c]);
      check_class(c, 1'b1, model_shadow[c]);
    end
  endtask

  task automatic take_lock(input bit expect_taken);
    logic [31:0] value;
    csr_write(12'h000, 32'h1);
    csr_read(12'h000, value);
    check(value == 32'(expect_taken), $sformatf("lock read %0h, expected %0b", value, expect_taken
          ));
  endtask

  // a swap still pending behind a running load refuses the lock, so ask again
  task automatic wait_lock();
    logic [31:0] value;
    value = 0;
    while (value != 32'h1) begin
      csr_write(12'h000, 32'h1);
      csr_read(12'h000, value);
    end
  endtask

  // loads
  task automatic issue_load(input load_cmd_t command, input data_mode_e mode);
    slot_mode[command.slot] = mode;
    load_valid = 1'b1;
    load = command;
    do @(posedge clk); while (!load_ready);
    // set once the previous load has ended, so none of its reads turns unknown
    slot_unknown[command.slot] = '0;
    if (mode == DATA_UNKNOWN) begin
      slot_unknown[command.slot][0] = command.weight_a == WEIGHT_ZERO;
      slot_unknown[command.slot][1] = command.weight_b == WEIGHT_ZERO;
    end
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  function automatic load_cmd_t random_command(input int weight_a, input int weight_b);
    load_cmd_t command;
    command = '0;
    command.slot = slot_t'($urandom_range(SLOTS_MAX - 1));
    command.core = core_t'($urandom_range(CORES_MAX - 1));
    command.buffer = 1'($urandom_range(1));
    command.params.valid = 1'b1;
    command.params.z256 = 1'($urandom_range(1));
    command.params.mb = 5'($urandom_range(2, 16));
    case ($urandom_range(
        3
    ))
      0: command.params.nb = 8'd144;
      1: command.params.nb = 8'd160;
      default: command.params.nb = 8'(command.params.mb + $urandom_range(1, 20));
    endcase
    command.weight_a = weight_t'(weight_a);
    command.weight_b = weight_t'(weight_b);
    command.class_a  = class_t'($urandom_range(DIE_CLASSES - 1));
    command.class_b  = class_t'($urandom_range(DIE_CLASSES - 1));
    return command;
  endfunction

  task automatic random_loads(input int count);
    for (int i = 0; i < count; i++) begin
      data_mode_e mode;
      mode = $urandom_range(9) == 0 ?
          DATA_ONES : ($urandom_range(19) == 0 ? DATA_ZEROS : DATA_RANDOM);
      issue_load(random_command($urandom_range(3), $urandom_range(3)), mode);
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic wait_idle();
    while (loads.size() != 0 || load_valid) @(negedge clk);
  endtask

  // soft buffer
  function automatic logic [LANES-1:0] plane_data(input data_mode_e mode);
    logic [LANES-1:0] value;
    case (mode)
      DATA_ONES: value = '1;
      DATA_ZEROS: value = '0;
      default: for (int w = 0; w < LANES / 32; w++) value[32*w+:32] = $urandom;
    endcase
    return value;
  endfunction

  always @(negedge clk) begin
    load_rd_ready <= rst_n && $urandom_range(99) < read_ready_percent;
    load_rd_data_valid <= 1'b0;
    if (rst_n && reads.size() != 0 && reads[0].due <= cycle) begin
      read_record_t head;
      head = reads.pop_front();
      load_rd_data_valid <= 1'b1;
      for (int r = 0; r < REPLICAS; r++) begin
        for (int p = 0; p < PLANES; p++) begin
          if (slot_unknown[head.slot][r]) load_rd_data[r][p] <= 'x;
          else load_rd_data[r][p] <= plane_data(slot_mode[head.slot]);
        end
      end
    end
  end

  // monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      loads.delete();
      reads.delete();
      returned.delete();
      model_reset();
    end else begin
      // read requests in column order
      if (load_rd_valid && load_rd_ready) begin
        read_record_t record;
        int due;
        due = cycle + SOFT_READ_LATENCY + $urandom_range(read_latency_max);
        if (reads.size() != 0 && reads[$].due > due) due = reads[$].due;
        record.due = due;
        record.slot = load_rd_slot;
        record.column = load_rd_column;
        check(loads.size() != 0, "read request without a load");
        if (loads.size() != 0) begin
          check(load_rd_slot == loads[0].command.slot, "read of the wrong slot");
        end
        reads.push_back(record);
      end

      if (load_rd_data_valid) begin
        planes_t planes;
        for (int r = 0; r < REPLICAS; r++) begin
          for (int p = 0; p < PLANES; p++) planes[r][p] = load_rd_data[r][p];
        end
        returned.push_back(planes);
      end

      // llr columns
      if (core_wr_valid) begin
        check(loads.size() != 0 && returned.size() != 0, "core write without a load");
        if (loads.size() != 0 && returned.size() != 0) begin
          planes_t planes;
          load_cmd_t command;
          int mismatches;
          planes = returned.pop_front();
          command = loads[0].command;
          mismatches = 0;
          check(core_wr_core == command.core && core_wr_buffer == command.buffer,
                "core write to the wrong buffer");
          check(core_wr_column == column_t'(loads[0].written), $sformatf(
                "core write column %0d, expected %0d", core_wr_column, loads[0].written));
          for (int lane = 0; lane < LANES; lane++) begin
            int pattern_a;
            int pattern_b;
            int expected;
            logic [LLR_W-1:0] got;
            pattern_a = {planes[0][2][lane], planes[0][1][lane], planes[0][0][lane]};
            pattern_b = {planes[1][2][lane], planes[1][1][lane], planes[1][0][lane]};
            expected = ks_merge(
              int'(loads[0].table_a[pattern_a]),
              int'(command.weight_a),
              int'(loads[0].table_b[pattern_b]),
              int'(command.weight_b)
            );
            got = core_wr_llr[lane*LLR_W+:LLR_W];
            if ($isunknown(got) || llr_t'(got) != llr_t'(expected)) begin
              if (mismatches < 4)
                $error(
                    "column %0d lane %0d: llr %0d, expected %0d (patterns %0d %0d)",
                    core_wr_column,
                    lane,
                    llr_t'(core_wr_llr[lane*LLR_W+:LLR_W]),
                    expected,
                    pattern_a,
                    pattern_b
                );
              mismatches++;
            end
          end
          if (mismatches != 0) errors++;
          loads[0].written++;
          columns_checked++;
        end
      end

      if (load_end_valid) begin
        check(loads.size() != 0, "load end without a load");
        if (loads.size() != 0) begin
          load_cmd_t command;
          command = loads[0].command;
          check(loads[0].written == int'(command.params.nb), $sformatf(
                "load end after %0d columns, expected %0d", loads[0].written, command.params.nb));
          check(
              load_end_slot == command.slot && load_end_core == command.core &&
                load_end_buffer == command.buffer,
              "load end fields");
          weight_pairs_seen[{command.weight_a, command.weight_b}]++;
          if (read_ready_percent == 100 && command.params.nb == 8'd144)
            fastest_load = min_of(fastest_load, cycle - loads[0].accepted_at);
          void'(loads.pop_front());
          loads_done++;
        end
      end

      // a load takes the tables active in the cycle it is accepted
      if (load_valid && load_ready) begin
        load_record_t record;
        record.command = load;
        record.table_a = model_active[load.class_a];
        record.table_b = model_active[load.class_b];
        record.written = 0;
        record.accepted_at = cycle;
        check(loads.size() == 0, "load accepted while another runs");
        loads.push_back(record);
      end

      // table updates as the unit sees them
      if (csr_rsp.ack && csr_req.write && !csr_rsp.error) begin
        case (csr_req.addr[11:0])
          12'h008: for (int e = 0; e < 4; e++) model_staging[e] = csr_req.wdata[8*e+:7];
          12'h00C: for (int e = 0; e < 4; e++) model_staging[4+e] = csr_req.wdata[8*e+:7];
          12'h004: begin
            model_shadow[csr_req.wdata[4:0]] = model_staging;
            model_dirty[csr_req.wdata[4:0]]  = 1'b1;
          end
          12'h010: if (csr_req.wdata[0]) model_swap();
          default: ;
        endcase
      end
      if (cal_wr_valid) begin
        model_shadow[cal_wr_class] = cal_wr_table;
        model_dirty[cal_wr_class]  = 1'b1;
      end
      if (cal_swap_valid) model_swap();
    end
  end

  // calibration side
  task automatic cal_take();
    cal_lock_req = 1'b1;
    do @(posedge clk); while (!cal_lock_grant);
    @(negedge clk);
  endtask

  task automatic cal_write(input int die_class, input llr_table_t entries);
    cal_wr_valid = 1'b1;
    cal_wr_class = class_t'(die_class);
    cal_wr_table = entries;
    @(negedge clk);
    cal_wr_valid = 1'b0;
  endtask

  task automatic cal_swap();
    cal_swap_valid = 1'b1;
    cal_lock_req   = 1'b0;
    @(negedge clk);
    cal_swap_valid = 1'b0;
  endtask

  task automatic quiet_inputs();
    load_valid = 1'b0;
    load = '0;
    csr_req = '0;
    cal_lock_req = 1'b0;
    cal_wr_valid = 1'b0;
    cal_wr_class = '0;
    cal_wr_table = '0;
    cal_swap_valid = 1'b0;
  endtask

  task automatic reset_cycles(input int count);
    rst_n = 1'b0;
    repeat (count) @(negedge clk);
  endtask

  // quiet outputs in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!load_ready && !load_rd_valid && !core_wr_valid && !load_end_valid && !csr_rsp.ack,
            "handshake output high in reset");
    end
  end

  // directed and random sequences
  task automatic test_first_cycle();
    logic [31:0] value;
    // the load and a register read both arrive in the first cycle out of reset
    load_valid = 1'b1;
    load = random_command(3, 3);
    slot_mode[load.slot] = DATA_RANDOM;
    csr_req.valid = 1'b1;
    csr_req.write = 1'b0;
    csr_req.addr = BASE | 16'h024;
    rst_n = 1'b1;
    @(posedge clk);
    check(load_ready, "load refused in the first cycle after reset");
    @(negedge clk);
    load_valid = 1'b0;
    @(posedge clk);
    check(csr_rsp.ack && !csr_rsp.error, "no answer to the first register read");
    value = 0;
    for (int e = 0; e < 4; e++) value[8*e+:7] = default_table() [e];
    check(csr_rsp.rdata == value, $sformatf("first read %h, expected %h", csr_rsp.rdata, value));
    @(negedge clk);
    csr_req = '0;
    wait_idle();
  endtask

  task automatic test_all_weights();
    // every weight pair on random data, then on a buffer of ones and of zeros
    for (int wa = 0; wa < 4; wa++) begin
      for (int wb = 0; wb < 4; wb++) begin
        issue_load(random_command(wa, wb), DATA_RANDOM);
        issue_load(random_command(wa, wb), DATA_ONES);
        issue_load(random_command(wa, wb), DATA_ZEROS);
      end
    end
    wait_idle();
  endtask

  task automatic test_unknown_excluded();
    // planes of a weight-0 replica left unknown, as rows that were never written
    for (int w = 1; w < 4; w++) begin
      issue_load(random_command(0, w), DATA_UNKNOWN);
      issue_load(random_command(w, 0), DATA_UNKNOWN);
    end
    issue_load(random_command(0, 0), DATA_UNKNOWN);
    wait_idle();
  endtask

  task automatic test_firmware_swap();
    int written[$];
    // tables with extreme entries, shadow only until the swap
    take_lock(1'b1);
    for (int i = 0; i < 6; i++) begin
      int die_class;
      die_class = $urandom_range(DIE_CLASSES - 1);
      write_class(die_class, random_table());
      written.push_back(die_class);
    end
    write_class(7, {PATTERNS{-7'sd64}});
    write_class(9, {PATTERNS{7'sd63}});
    random_loads(4);
    wait_idle();
    check_all_classes();
    csr_write(12'h010, 32'h1);
    take_lock(1'b1);
    csr_write(12'h010, 32'h0);
    check_all_classes();
    for (int wa = 0; wa < 4; wa++) begin
      for (int wb = 0; wb < 4; wb++) begin
        load_cmd_t command;
        command = random_command(wa, wb);
        command.class_a = 5'd7;
        command.class_b = class_t'($urandom_range(1) ? 9 : 7);
        issue_load(command, DATA_RANDOM);
      end
    end
    random_loads(6);
    wait_idle();
    csr_write(12'h000, 32'h0);
  endtask

  task automatic test_swap_during_load();
    logic [31:0] value;
    load_cmd_t command;
    // a slow load runs while the swap is asked for
    take_lock(1'b1);
    write_class(3, random_table());
    write_class(4, random_table());
    read_ready_percent = 10;
    command = random_command(3, 3);
    command.params.nb = 8'd160;
    command.class_a = 5'd3;
    command.class_b = 5'd4;
    issue_load(command, DATA_RANDOM);
    repeat (20) @(negedge clk);
    csr_write(12'h010, 32'h1);
    csr_read(12'h014, value);
    check(value == 32'h1, $sformatf("status %h during the load, expected swap pending", value));
    take_lock(1'b0);
    csr_write(12'h004, 32'd3, 1'b1);
    csr_write(12'h010, 32'h1, 1'b1);
    check(loads.size() == 1, "the slow load ended too early for the test");
    // the next load waits for the swap and uses the new tables
    issue_load(command, DATA_RANDOM);
    read_ready_percent = 100;
    wait_idle();
    csr_read(12'h014, value);
    check(value == 32'h0, $sformatf("status %h after the load", value));
    check_class(3, 1'b0, model_shadow[3]);
    check_class(4, 1'b0, model_shadow[4]);
  endtask

  task automatic test_lock_rules();
    logic [31:0] value;
    // no lock: class and swap writes refused, nothing changes
    csr_write(12'h004, 32'd5, 1'b1);
    csr_write(12'h010, 32'h1, 1'b1);
    csr_read(12'h014, value);
    check(value == 32'h0, "refused swap left a pending swap");
    // calibration holds, firmware is refused
    cal_take();
    csr_read(12'h014, value);
    check(value == 32'h2, $sformatf("status %h, expected calibration holds", value));
    take_lock(1'b0);
    csr_write(12'h004, 32'd5, 1'b1);
    cal_write(11, random_table());
    cal_write(12, random_table());
    random_loads(3);
    wait_idle();
    check_all_classes();
    cal_swap();
    random_loads(3);
    wait_idle();
    check_all_classes();
    // firmware holds, calibration waits until it is given back
    take_lock(1'b1);
    cal_lock_req = 1'b1;
    repeat (10) @(negedge clk);
    check(!cal_lock_grant, "calibration granted while firmware holds");
    write_class(20, random_table());
    csr_write(12'h000, 32'h0);
    repeat (3) @(negedge clk);
    check(cal_lock_grant, "calibration not granted after firmware gave back");
    take_lock(1'b0);
    cal_write(21, random_table());
    // calibration gives back without a swap, firmware swaps both classes
    cal_lock_req = 1'b0;
    repeat (2) @(negedge clk);
    take_lock(1'b1);
    csr_write(12'h010, 32'h1);
    random_loads(2);
    wait_idle();
    check_all_classes();
  endtask

  task automatic test_register_map();
    logic [31:0] value;
    csr_write(12'h008, 32'hFFFF_FFFF);
    csr_read(12'h008, value);
    check(value == 32'h7F7F_7F7F, $sformatf("DATA0 read %h", value));
    csr_write(12'h00C, 32'h8081_7F00);
    csr_read(12'h00C, value);
    check(value == 32'h0001_7F00, $sformatf("DATA1 read %h", value));
    csr_read(12'h004, value);
    check(value == 0, "write-only LLR_CLASS read nonzero");
    csr_read(12'h010, value);
    check(value == 0, "write-only LLR_SWAP read nonzero");
    csr_write(12'h014, 32'hFFFF_FFFF);
    csr_read(12'h014, value);
    check(value == 0, "status changed by a write");
    csr_write(12'h020, 32'hFFFF_FFFF);
    csr_read(12'h020, value);
    check(value == 32'h11F, $sformatf("READ_SELECT read %h", value));
    csr_write(12'h024, 32'h1234_5678);
    csr_write(12'h018, 32'h1, 1'b1);
    csr_read(12'h01C, value, 1'b1);
    csr_read(12'h02C, value, 1'b1);
    csr_read(12'hFFC, value, 1'b1);
  endtask

  task automatic test_reset_in_load();
    // reset in the middle of a load and of a register access
    read_ready_percent = 60;
    fork
      random_loads(50);
      begin
        take_lock(1'b1);
        write_class(2, random_table());
      end
    join_none
    repeat (300) @(negedge clk);
    disable fork;
    quiet_inputs();
    reset_cycles(3);
    read_ready_percent = 100;
    test_first_cycle();
    check_all_classes();
    random_loads(5);
    wait_idle();
  endtask

  task automatic test_random_mix();
    read_ready_percent = 70;
    read_latency_max   = 8;
    fork
      random_loads(60);
      begin
        for (int i = 0; i < 12; i++) begin
          if ($urandom_range(1)) begin
            wait_lock();
            repeat ($urandom_range(
                1, 3
            ))
            write_class($urandom_range(DIE_CLASSES - 1), random_table());
            if ($urandom_range(3) != 0) csr_write(12'h010, 32'h1);
            else csr_write(12'h000, 32'h0);
          end else begin
            cal_take();
            repeat ($urandom_range(
                1, 3
            ))
            cal_write($urandom_range(DIE_CLASSES - 1), random_table());
            cal_swap();
          end
          repeat ($urandom_range(50, 400)) @(negedge clk);
        end
      end
    join
    wait_idle();
    read_ready_percent = 100;
    read_latency_max   = 0;
    check_all_classes();
  endtask

  initial begin
    void'($urandom(32'd20261));
    quiet_inputs();
    model_reset();
    repeat (4) @(negedge clk);

    test_first_cycle();
    check_all_classes();
    test_all_weights();
    test_unknown_excluded();
    test_register_map();
    test_firmware_swap();
    test_swap_during_load();
    test_lock_rules();
    test_random_mix();
    test_reset_in_load();

    for (int pair = 0; pair < 16; pair++)
    check(weight_pairs_seen[pair] >= 3, $sformatf(
          "weight pair %0d loaded %0d times", pair, weight_pairs_seen[pair]));
    check(loads_done > 150, $sformatf("only %0d loads ended", loads_done));
    $display("tb_mapper: %0d loads, %0d columns checked", loads_done, columns_checked);
    $display("tb_mapper: a 144-column load took %0d cycles from acceptance to its end",
             fastest_load);
    if (errors == 0) $display("PASS tb_mapper");
    else $display("FAIL tb_mapper %0d errors", errors);
    $finish;
  end

endmodule
