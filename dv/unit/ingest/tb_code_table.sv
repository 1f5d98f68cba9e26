`timescale 1ns / 1ps

module tb_code_table;
  import ks_pkg::*;

  `include "dv/model/ks_model_dpi.svh"

  localparam int PORTS = 4;
  localparam int VERSIONS = NUM_CODES * NUM_VERSIONS;
  localparam int WATCHDOG = 600000;
  localparam int COMMIT_LIMIT = 1400;
  localparam int IMAGE_WORDS = 4096;
  localparam int VIEW_BASE = 'h400;
  localparam int SCHED_BASE = 'h800;

  // model code slots and their kinds
  localparam int MODEL_DEFAULT = 0;
  localparam int MODEL_SMALL = 1;
  localparam int KS_P_Z = 1;
  localparam int KS_P_MB = 2;
  localparam int KS_P_NB = 3;
  localparam int KS_P_E = 4;
  localparam int KS_TEST_SMALL = 0;

  // register addresses
  localparam int CODE_SELECT = 'h1000;
  localparam int CODE_ADDR = 'h1004;
  localparam int CODE_DATA = 'h1008;
  localparam int CODE_COMMIT = 'h100C;
  localparam int CODE_STATUS = 'h1010;
  localparam int CODE_REFS = 'h1020;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_code_table: watchdog at cycle %0d", cycle);
  end

  // design under test
  csr_req_t                   csr_req = '0;
  csr_rsp_t                   csr_rsp;
  logic                       current_valid        [NUM_CODES];
  version_t                   current_version      [NUM_CODES];
  logic                       bind_valid = 1'b0;
  code_id_t                   bind_code = '0;
  version_t                   bind_version = '0;
  logic                       release_valid = 1'b0;
  code_id_t                   release_code = '0;
  version_t                   release_version = '0;
  code_params_t               params               [ VERSIONS];
  logic                       cv_en                [    PORTS];
  code_id_t                   cv_code              [    PORTS];
  version_t                   cv_version           [    PORTS];
  logic          [CIRC_W-1:0] cv_index             [    PORTS];
  logic                       cv_valid             [    PORTS];
  column_entry_t              cv_entry             [    PORTS];
  logic                       sch_en = 1'b0;
  code_id_t                   sch_code = '0;
  version_t                   sch_version = '0;
  logic          [CIRC_W-1:0] sch_index = '0;
  logic                       sch_valid;
  sched_entry_t               sch_entry;
  logic                       commit_irq;

  ks_code_table #(
      .NUM_PORTS(PORTS)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_csr_req        (csr_req),
      .o_csr_rsp        (csr_rsp),
      .o_current_valid  (current_valid),
      .o_current_version(current_version),
      .i_bind_valid     (bind_valid),
      .i_bind_code      (bind_code),
      .i_bind_version   (bind_version),
      .i_release_valid  (release_valid),
      .i_release_code   (release_code),
      .i_release_version(release_version),
      .o_params         (params),
      .i_cv_en          (cv_en),
      .i_cv_code        (cv_code),
      .i_cv_version     (cv_version),
      .i_cv_index       (cv_index),
      .o_cv_valid       (cv_valid),
      .o_cv_entry       (cv_entry),
      .i_sch_en         (sch_en),
      .i_sch_code       (sch_code),
      .i_sch_version    (sch_version),
      .i_sch_index      (sch_index),
      .o_sch_valid      (sch_valid),
      .o_sch_entry      (sch_entry),
      .o_commit_irq     (commit_irq)
  );

  // image of every version as firmware wrote it, defined fields only
  int unsigned image[VERSIONS][IMAGE_WORDS];
  int irq_count = 0;

  always @(posedge clk) if (rst_n && commit_irq) irq_count <= irq_count + 1;

  function automatic int unsigned field_mask(input int address);
    if (address == 0) return 32'h00FF_1F01;
    if (address == 1) return 32'h0000_03FF;
    if (address >= VIEW_BASE && address < VIEW_BASE + CIRC_MAX) return 32'h0000_8FFF;
    if (address >= SCHED_BASE && address < SCHED_BASE + CIRC_MAX) return 32'h008F_FFFF;
    return 0;
  endfunction

  `include "csr_tasks.svh"

  task automatic select(input int code, input int version);
    write_reg(CODE_SELECT, (version << 4) | code, 1'b0, "select");
  endtask

  // image words, each followed by the address increment of the window
  task automatic write_words(input int slot, input int address, input int unsigned words[$],
                             input bit expect_error);
    write_reg(CODE_ADDR, address, 1'b0, "image address");
    foreach (words[i]) begin
      write_reg(CODE_DATA, words[i], expect_error, "image word");
      if (!expect_error) image[slot][address+i] = words[i] & field_mask(address + i);
    end
  endtask

  task automatic load_model_code(input int code, input int version, input int model_slot);
    int unsigned words[$];
    int count;
    int slot;
    slot = code * NUM_VERSIONS + version;
    select(code, version);
    count = ks_code_param(model_slot, KS_P_E);
    words = {ks_code_image_word(model_slot, 0), ks_code_image_word(model_slot, 1)};
    write_words(slot, 0, words, 1'b0);
    words.delete();
    for (int i = 0; i < count; i++) words.push_back(ks_code_image_word(model_slot, VIEW_BASE + i));
    write_words(slot, VIEW_BASE, words, 1'b0);
    words.delete();
    for (int i = 0; i < count; i++) words.push_back(ks_code_image_word(model_slot, SCHED_BASE + i));
    write_words(slot, SCHED_BASE, words, 1'b0);
  endtask

  // commit the selected version and wait for the result
  task automatic commit(input int expected_result, input string what);
    int unsigned status;
    int start;
    int irq_before;
    irq_before = irq_count;
    write_reg(CODE_COMMIT, 1, 1'b0, what);
    start = cycle;
    do read_reg(CODE_STATUS, status, 1'b0, what); while (status[0]);
    if (cycle - start > COMMIT_LIMIT) begin
      $error("%s: commit took %0d cycles, limit %0d", what, cycle - start, COMMIT_LIMIT);
      errors++;
    end
    if (int'(status[7:4]) != expected_result) begin
      $error("%s: commit result %0d, expected %0d", what, status[7:4], expected_result);
      errors++;
    end
    repeat (2) @(negedge clk);
    if (irq_count != irq_before + 1) begin
      $error("%s: %0d commit interrupts, expected one", what, irq_count - irq_before);
      errors++;
    end
  endtask

  function automatic bit slot_valid(input int unsigned status, input int slot);
    return status[8+slot];
  endfunction

  // firmware image built in the testbench
  int unsigned param_word;
  int unsigned count_word;
  int unsigned view_words [$];
  int unsigned sched_words[$];

  function automatic int unsigned view_word(input int row, input int shift, input bit last);
    return (int'(last) << 15) | (row << 8) | shift;
  endfunction

  function automatic int unsigned sched_word(input int row, input int column, input int shift,
                                             input bit last);
    return (int'(last) << 23) | (row << 16) | (column << 8) | shift;
  endfunction

  // Mb = 2, Nb = 4 with Z = 128: row 0 holds columns 0 to 2, row 1 columns 1 to 3
  task automatic base_image();
    param_word = (4 << 16) | (2 << 8) | 0;
    view_words = {
      view_word(0, 5, 1),
      view_word(0, 6, 0),
      view_word(1, 7, 1),
      view_word(0, 8, 0),
      view_word(1, 9, 1),
      view_word(1, 10, 1)
    };
    sched_words = {
      sched_word(0, 0, 5, 0),
      sched_word(0, 1, 6, 0),
      sched_word(0, 2, 8, 1),
      sched_word(1, 1, 7, 0),
      sched_word(1, 2, 9, 0),
      sched_word(1, 3, 10, 1)
    };
    count_word = view_words.size();
  endtask

  // Mb = 2, Nb = 4: row 0 holds column 0 alone, row 1 columns 0 to 3, so the layer of row 0 has
  // one entry and nothing else in the image is wrong
  task automatic single_entry_image(input bit single_last);
    param_word = (4 << 16) | (2 << 8) | 0;
    view_words = {
      view_word(0, 5, 0),
      view_word(1, 6, 1),
      view_word(1, 7, 1),
      view_word(1, 8, 1),
      view_word(1, 9, 1)
    };
    sched_words = {
      sched_word(1, 0, 6, 0),
      sched_word(1, 1, 7, 0),
      sched_word(1, 2, 8, 0),
      sched_word(1, 3, 9, 1)
    };
    if (single_last) sched_words.push_back(sched_word(0, 0, 5, 1));
    else sched_words.push_front(sched_word(0, 0, 5, 1));
    count_word = view_words.size();
  endtask

  task automatic write_image(input int code, input int version);
    int unsigned words[$];
    int slot;
    slot = code * NUM_VERSIONS + version;
    select(code, version);
    words = {param_word, count_word};
    write_words(slot, 0, words, 1'b0);
    write_words(slot, VIEW_BASE, view_words, 1'b0);
    write_words(slot, SCHED_BASE, sched_words, 1'b0);
  endtask

  // code 2 takes the images, always in the version that is not current
  task automatic limit_case(input string what, input int expected_result);
    int unsigned status;
    int version;
    int current;
    version = current_valid[2] ? 1 - int'(current_version[2]) : 0;
    current = int'(current_version[2]);
    write_image(2, version);
    commit(expected_result, what);
    read_reg(CODE_STATUS, status, 1'b0, what);
    if (slot_valid(status, 4 + version) != (expected_result == 0)) begin
      $error("%s: valid bit %0d after result %0d", what, slot_valid(status, 4 + version),
             expected_result);
      errors++;
    end
    if (int'(current_version[2]) != (expected_result == 0 ? version : current)) begin
      $error("%s: current version %0d after result %0d", what, current_version[2], expected_result);
      errors++;
    end
  endtask

  // readers of the column view and the schedule, checked against the image
  bit          read_on = 1'b0;
  int          readable        [$];
  int unsigned view_reads = 0;
  int unsigned sched_reads = 0;

  typedef struct {
    int slot;
    int index;
  } read_t;

  read_t view_expect[PORTS][$];
  read_t sched_expect[$];

  function automatic int entry_count(input int slot);
    return int'(image[slot][1] & 32'h3FF);
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_reader
    initial begin
      cv_en[p] = 1'b0;
      cv_code[p] = '0;
      cv_version[p] = '0;
      cv_index[p] = '0;
    end

    always @(negedge clk) begin
      cv_en[p] <= 1'b0;
      if (rst_n && read_on && readable.size() != 0 && $urandom_range(0, 3) != 0) begin
        int slot;
        int index;
        slot  = readable[$urandom_range(0, readable.size()-1)];
        index = $urandom_range(0, entry_count(slot) - 1);
        cv_en[p] <= 1'b1;
        cv_code[p] <= code_id_t'(slot / NUM_VERSIONS);
        cv_version[p] <= version_t'(slot % NUM_VERSIONS);
        cv_index[p] <= CIRC_W'(index);
        view_expect[p].push_back('{slot, index});
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        view_expect[p].delete();
      end else if (cv_valid[p]) begin
        read_t want;
        int unsigned word;
        column_entry_t expected;
        if (view_expect[p].size() == 0) begin
          $error("column view port %0d answered a read never made", p);
          errors++;
        end else begin
          want = view_expect[p].pop_front();
          word = image[want.slot][VIEW_BASE+want.index];
          expected = '{last: word[15], row: word[11:8], shift: word[7:0]};
          if (cv_entry[p] !== expected) begin
            $error("column view port %0d, version %0d entry %0d: %p, expected %p", p, want.slot,
                   want.index, cv_entry[p], expected);
            errors++;
          end
          view_reads++;
        end
      end
    end
  end

  always @(negedge clk) begin
    sch_en <= 1'b0;
    if (rst_n && read_on && readable.size() != 0 && $urandom_range(0, 1) != 0) begin
      int slot;
      int index;
      slot  = readable[$urandom_range(0, readable.size()-1)];
      index = $urandom_range(0, entry_count(slot) - 1);
      sch_en <= 1'b1;
      sch_code <= code_id_t'(slot / NUM_VERSIONS);
      sch_version <= version_t'(slot % NUM_VERSIONS);
      sch_index <= CIRC_W'(index);
      sched_expect.push_back('{slot, index});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_expect.delete();
    end else if (sch_valid) begin
      read_t want;
      int unsigned word;
      sched_entry_t expected;
      if (sched_expect.size() == 0) begin
        $error("schedule port answered a read never made");
        errors++;
      end else begin
        want = sched_expect.pop_front();
        word = image[want.slot][SCHED_BASE+want.index];
        expected = '{last: word[23], row: word[19:16], column: word[15:8], shift: word[7:0]};
        if (sch_entry !== expected) begin
          $error("schedule version %0d entry %0d: %p, expected %p", want.slot, want.index,
                 sch_entry, expected);
          errors++;
        end
        sched_reads++;
      end
    end
  end

  task automatic check_params(input int slot, input int model_slot, input string what);
    code_params_t expected;
    expected = '{
        valid: 1'b1,
        z256: ks_code_param(model_slot, KS_P_Z) == 256,
        mb: (ROW_W + 1)'(ks_code_param(model_slot, KS_P_MB)),
        nb: COL_W'(ks_code_param(model_slot, KS_P_NB)),
        circulants: (CIRC_W + 1)'(ks_code_param(model_slot, KS_P_E))
    };
    if (params[slot] !== expected) begin
      $error("%s: parameters %p, expected %p", what, params[slot], expected);
      errors++;
    end
  endtask

  task automatic pulse_bind(input int code, input int version, input int times);
    repeat (times) begin
      @(negedge clk);
      bind_valid = 1'b1;
      bind_code = code_id_t'(code);
      bind_version = version_t'(version);
      @(negedge clk);
      bind_valid = 1'b0;
    end
  endtask

  task automatic pulse_release(input int code, input int version, input int times);
    repeat (times) begin
      @(negedge clk);
      release_valid = 1'b1;
      release_code = code_id_t'(code);
      release_version = version_t'(version);
      @(negedge clk);
      release_valid = 1'b0;
    end
  endtask

  task automatic reset_block(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // a read of CODE_STATUS already on the bus when reset ends
  task automatic leave_reset_with_access(input string what);
    @(negedge clk);
    csr_req = '{valid: 1'b1, write: 1'b0, addr: CSR_ADDR_W'(CODE_STATUS), wdata: '0};
    rst_n   = 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!csr_rsp.ack || csr_rsp.error || csr_rsp.rdata !== 32'h0) begin
      $error("%s: first-cycle status read gave ack %0d error %0d data %h", what, csr_rsp.ack,
             csr_rsp.error, csr_rsp.rdata);
      errors++;
    end
    @(negedge clk);
    csr_req = '0;
    for (int v = 0; v < VERSIONS; v++) begin
      if (params[v].valid) begin
        $error("%s: version %0d valid after reset", what, v);
        errors++;
      end
    end
  endtask

  initial begin
    int unsigned value;
    int unsigned status;

    if (ks_code_load_default(
            MODEL_DEFAULT
        ) != 0 || ks_code_make_test(
            MODEL_SMALL, KS_TEST_SMALL, 5
        ) != 0) begin
      $fatal(1, "tb_code_table: the model refused its codes");
    end

    repeat (4) @(negedge clk);
    leave_reset_with_access("first cycle after reset");

    // default code into code 0 version 0
    load_model_code(0, 0, MODEL_DEFAULT);
    commit(0, "default code");
    read_reg(CODE_STATUS, status, 1'b0, "status");
    if (!slot_valid(
            status, 0
        ) || status[16] !== 1'b0 || !current_valid[0] || current_version[0] !== 1'b0) begin
      $error("default code not current after commit, status %h", status);
      errors++;
    end
    check_params(0, MODEL_DEFAULT, "default code");

    // readback through the window
    select(0, 0);
    for (int i = 0; i < 60; i++) begin
      int address;
      case (i % 4)
        0: address = i < 4 ? i / 4 : $urandom_range(0, 1);
        1: address = VIEW_BASE + $urandom_range(0, 575);
        2: address = SCHED_BASE + $urandom_range(0, 575);
        default: begin
          do address = $urandom_range(2, IMAGE_WORDS - 1); while (field_mask(address) != 0);
        end
      endcase
      write_reg(CODE_ADDR, address, 1'b0, "readback address");
      expect_reg(CODE_DATA, image[0][address], $sformatf("readback of image word %h", address));
    end

    // readers on the default code while firmware loads another version
    readable = {0};
    read_on  = 1'b1;
    load_model_code(1, 1, MODEL_SMALL);
    commit(0, "small code under reads");
    check_params(3, MODEL_SMALL, "small code");
    readable.push_back(3);
    repeat (2000) @(negedge clk);

    // writes refused while bound or current
    pulse_bind(0, 0, 3);
    expect_reg(CODE_REFS + 4 * 0, 3, "references after three binds");
    select(0, 0);
    write_reg(CODE_DATA, 0, 1'b1, "write to the current, bound version");
    write_reg(CODE_COMMIT, 1, 1'b1, "commit of the current version");
    load_model_code(0, 1, MODEL_DEFAULT);
    commit(0, "second version of code 0");
    if (current_version[0] !== 1'b1) begin
      $error("code 0 version 1 not current");
      errors++;
    end
    readable.push_back(1);
    select(0, 0);
    write_reg(CODE_DATA, 0, 1'b1, "write to a bound version that is no longer current");
    @(negedge clk);
    bind_valid = 1'b1;
    bind_code = 0;
    bind_version = 0;
    release_valid = 1'b1;
    release_code = 0;
    release_version = 0;
    @(negedge clk);
    bind_valid = 1'b0;
    release_valid = 1'b0;
    expect_reg(CODE_REFS + 4 * 0, 3, "bind and release in one cycle");
    pulse_release(0, 0, 3);
    expect_reg(CODE_REFS + 4 * 0, 0, "references after release");
    readable = {1, 3};
    repeat (8) @(negedge clk);
    select(0, 0);
    write_reg(CODE_ADDR, 0, 1'b0, "address");
    write_reg(CODE_DATA, image[0][0], 1'b0, "write to a released version");
    read_reg(CODE_STATUS, status, 1'b0, "status");
    if (slot_valid(status, 0)) begin
      $error("first write left version 0 valid");
      errors++;
    end

    // a commit with each limit violated, on code 2 version 0
    base_image();
    limit_case("valid small image", 0);
    base_image();
    param_word = (4 << 16) | (1 << 8);
    limit_case("Mb of 1", 2);
    base_image();
    param_word = (20 << 16) | (17 << 8);
    limit_case("Mb of 17", 2);
    base_image();
    param_word = (2 << 16) | (2 << 8);
    limit_case("Nb equal to Mb", 3);
    base_image();
    param_word = (161 << 16) | (2 << 8);
    limit_case("Nb of 161", 3);
    base_image();
    count_word = 0;
    limit_case("no circulants", 4);
    base_image();
    count_word = 641;
    limit_case("641 circulants", 4);
    base_image();
    param_word = (5 << 16) | (2 << 8);
    limit_case("four columns for Nb of 5", 5);
    base_image();
    view_words[5] = view_word(1, 10, 0);
    limit_case("last column without its last flag", 5);
    base_image();
    param_word = (17 << 16) | (16 << 8);
    view_words.delete();
    for (int i = 0; i < 17; i++) view_words.push_back(view_word(i % 16, 1, i == 16));
    for (int c = 1; c < 17; c++) view_words.push_back(view_word(c % 16, 1, 1));
    count_word = view_words.size();
    limit_case("column of 17 circulants", 5);
    base_image();
    sched_words[0] = sched_word(0, 0, 5, 1);
    limit_case("layer of one entry", 6);
    single_entry_image(1'b0);
    limit_case("first layer of one entry, no other fault", 6);
    single_entry_image(1'b1);
    limit_case("last layer of one entry, no other fault", 6);
    base_image();
    sched_words[3] = sched_word(0, 1, 7, 0);
    limit_case("row used by two layers", 6);
    base_image();
    sched_words[4] = sched_word(0, 2, 9, 0);
    limit_case("entry outside its layer's row", 6);
    base_image();
    sched_words[2] = sched_word(0, 2, 8, 0);
    sched_words[5] = sched_word(1, 3, 10, 0);
    limit_case("schedule without a last entry", 6);
    base_image();
    param_word = (66 << 16) | (2 << 8);
    view_words.delete();
    sched_words.delete();
    for (int c = 0; c < 66; c++) begin
      if (c < 64) view_words.push_back(view_word(0, 3, 1));
      else if (c == 64) begin
        view_words.push_back(view_word(0, 3, 0));
        view_words.push_back(view_word(1, 4, 1));
      end else view_words.push_back(view_word(1, 4, 1));
    end
    for (int c = 0; c < 65; c++) sched_words.push_back(sched_word(0, c, 3, c == 64));
    sched_words.push_back(sched_word(1, 64, 4, 0));
    sched_words.push_back(sched_word(1, 65, 4, 1));
    count_word = view_words.size();
    limit_case("layer of 65 entries", 6);
    base_image();
    view_words[1] = view_word(0, 200, 0);
    limit_case("shift of Z or more in the column view", 7);
    base_image();
    sched_words[4] = sched_word(1, 2, 128, 0);
    limit_case("shift of Z or more in the schedule", 7);
    base_image();
    view_words[2] = view_word(2, 7, 1);
    limit_case("row of Mb in the column view", 8);
    base_image();
    sched_words[5] = sched_word(1, 4, 10, 1);
    limit_case("column of Nb in the schedule", 8);
    base_image();
    view_words[2] = view_word(3, 200, 1);
    limit_case("shift and row both out of range", 7);
    base_image();
    sched_words[0] = sched_word(0, 0, 99, 0);
    limit_case("views that disagree", 0);

    // the largest image, and the window while the commit runs
    param_word = (160 << 16) | (16 << 8) | 1;
    view_words.delete();
    sched_words.delete();
    for (int c = 0; c < 160; c++) begin
      for (int k = 0; k < 4; k++)
      view_words.push_back(view_word((c + k) % 16, (c * 7 + k) % 256, k == 3));
    end
    for (int r = 0; r < 16; r++) begin
      int placed;
      placed = 0;
      for (int c = 0; c < 160; c++) begin
        for (int k = 0; k < 4; k++) begin
          if ((c + k) % 16 == r) begin
            placed++;
            sched_words.push_back(sched_word(r, c, (c * 7 + k) % 256, placed == 40));
          end
        end
      end
    end
    count_word = view_words.size();
    write_image(2, 1 - int'(current_version[2]));
    write_reg(CODE_COMMIT, 1, 1'b0, "largest image");
    read_reg(CODE_STATUS, status, 1'b0, "status while busy");
    if (!status[0]) begin
      $error("status not busy during a commit");
      errors++;
    end
    write_reg(CODE_SELECT, 0, 1'b1, "select while busy");
    read_reg(CODE_DATA, value, 1'b1, "window read while busy");
    write_reg(CODE_COMMIT, 1, 1'b1, "commit while busy");
    begin
      int start;
      start = cycle;
      do read_reg(CODE_STATUS, status, 1'b0, "status"); while (status[0]);
      if (status[7:4] != 0 || !slot_valid(status, 4 + int'(current_version[2]))) begin
        $error("largest image refused with result %0d", status[7:4]);
        errors++;
      end
      $display("tb_code_table: largest image committed within %0d cycles of the busy read",
               cycle - start);
    end
    readable = {1, 3, 4 + int'(current_version[2])};
    repeat (1000) @(negedge clk);

    // undefined and read-only registers
    read_reg('h1014, value, 1'b1, "undefined offset");
    write_reg('h1040, 1, 1'b1, "undefined offset beyond the references");
    write_reg(CODE_STATUS, 32'hFFFF_FFFF, 1'b0, "write to the status");
    read_reg(CODE_COMMIT, value, 1'b0, "read of the commit register");

    // reset during a commit and during reads
    select(0, 0);
    write_reg(CODE_COMMIT, 1, 1'b0, "commit cut by reset");
    repeat (50) @(negedge clk);
    read_on = 1'b0;
    reset_block(3);
    leave_reset_with_access("first cycle after a reset in traffic");
    for (int v = 0; v < VERSIONS; v++) expect_reg(CODE_REFS + 4 * v, 0, "references after reset");
    for (int v = 0; v < VERSIONS; v++) for (int a = 0; a < IMAGE_WORDS; a++) image[v][a] = 0;
    load_model_code(3, 0, MODEL_SMALL);
    commit(0, "small code after reset");
    readable = {6};
    read_on  = 1'b1;
    repeat (500) @(negedge clk);
    read_on = 1'b0;
    repeat (10) @(negedge clk);

    $display("tb_code_table: %0d column view reads and %0d schedule reads checked", view_reads,
             sched_reads);
    if (view_reads < 1000 || sched_reads < 500) begin
      $error("too few reads checked");
      errors++;
    end
    if (errors == 0) $display("PASS tb_code_table");
    else $display("FAIL tb_code_table %0d errors", errors);
    $finish;
  end

endmodule
