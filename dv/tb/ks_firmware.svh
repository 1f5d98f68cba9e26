class ks_firmware;
  virtual ks_tb_if vif;
  ks_random rng;
  ks_host_memory mem;
  ks_scoreboard sb;
  ks_flash_backend flash;
  build_t build;

  bit csr_busy;
  int csr_delay_max = 2;
  int csr_limit = 4000;

  // rings
  longint unsigned sq_base;
  longint unsigned cq_base;
  int sq_size;
  int cq_size;
  int sq_tail;
  int sq_head;
  int cq_head;
  int cq_phase;
  bit cq_hold;
  int irq_enable;
  int irq_seen[5];
  int reaped;

  // reaper control
  bit reaper_on;
  bit reaper_idle = 1;
  int reap_interval = 64;

  int current_version[4];
  bit code_loaded[4];
  int timeout = 600000;

  function new(virtual ks_tb_if bus, build_t build_value, longint unsigned seed);
    vif = bus;
    build = build_value;
    rng = new(seed);
    forget();
  endfunction

  function void forget();
    csr_busy = 0;
    sq_tail = 0;
    sq_head = 0;
    cq_head = 0;
    cq_phase = 1;
    cq_hold = 0;
    irq_enable = 0;
    reaped = 0;
    foreach (current_version[c]) begin
      current_version[c] = 1;
      code_loaded[c] = 0;
    end
    timeout = 600000;
  endfunction

  function void idle_csr();
    vif.csr_awvalid <= 0;
    vif.csr_wvalid <= 0;
    vif.csr_bready <= 0;
    vif.csr_arvalid <= 0;
    vif.csr_rready <= 0;
  endfunction

  task lock();
    while (csr_busy) @(posedge vif.clk);
    csr_busy = 1;
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output int resp);
    int aw_delay = rng.range(0, csr_delay_max);
    int w_delay = rng.range(0, csr_delay_max);
    int b_delay = rng.range(0, csr_delay_max);
    bit aw_done = 0;
    bit w_done = 0;
    int count = 0;
    lock();
    resp = -1;
    while (!(aw_done && w_done)) begin
      if (!aw_done && count == aw_delay) begin
        vif.csr_awvalid <= 1;
        vif.csr_awaddr <= addr;
      end
      if (!w_done && count == w_delay) begin
        vif.csr_wvalid <= 1;
        vif.csr_wdata <= data;
        vif.csr_wstrb <= 4'hF;
      end
      @(posedge vif.clk);
      count++;
      if (vif.csr_awvalid && vif.csr_awready) begin
        aw_done = 1;
        vif.csr_awvalid <= 0;
      end
      if (vif.csr_wvalid && vif.csr_wready) begin
        w_done = 1;
        vif.csr_wvalid <= 0;
      end
      if (!vif.rst_n || count > csr_limit) break;
    end
    count = 0;
    while (aw_done && w_done) begin
      vif.csr_bready <= count >= b_delay;
      @(posedge vif.clk);
      count++;
      if (vif.csr_bvalid && vif.csr_bready) begin
        resp = vif.csr_bresp;
        break;
      end
      if (!vif.rst_n || count > csr_limit) break;
    end
    if (resp < 0 && vif.rst_n) tb_error($sformatf("csr write %h: no response", addr));
    idle_csr();
    csr_busy = 0;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output int resp);
    int r_delay = rng.range(0, csr_delay_max);
    int count = 0;
    bit ar_done = 0;
    lock();
    resp = -1;
    data = 0;
    vif.csr_arvalid <= 1;
    vif.csr_araddr <= addr;
    while (1) begin
      vif.csr_rready <= ar_done && count >= r_delay;
      @(posedge vif.clk);
      count++;
      if (vif.csr_arvalid && vif.csr_arready) begin
        ar_done = 1;
        vif.csr_arvalid <= 0;
        count = 0;
      end
      if (vif.csr_rvalid && vif.csr_rready) begin
        data = vif.csr_rdata;
        resp = vif.csr_rresp;
        break;
      end
      if (!vif.rst_n || count > csr_limit) break;
    end
    if (resp < 0 && vif.rst_n) tb_error($sformatf("csr read %h: no response", addr));
    idle_csr();
    csr_busy = 0;
  endtask

  task write_ok(bit [15:0] addr, bit [31:0] data);
    int resp;
    write(addr, data, resp);
    if (resp != RESP_OKAY && resp >= 0)
      tb_error($sformatf("csr write %h = %h: response %0d", addr, data, resp));
  endtask

  task read_ok(bit [15:0] addr, output bit [31:0] data);
    int resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY && resp >= 0) tb_error($sformatf("csr read %h: response %0d", addr, resp));
  endtask

  task expect_reg(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read_ok(addr, data);
    if (data !== expected)
      tb_error($sformatf("%s (%h) reads %h, expected %h", what, addr, data, expected));
  endtask

  task read_counter(bit [15:0] addr, output int value);
    bit [31:0] data;
    read_ok(addr, data);
    value = data;
  endtask

  // reset values of the registers that the tests rely on
  task check_reset_values();
    bit [31:0] build_word = {3'b0, 5'(build.slots), 4'b0, 4'(build.ports), 8'(build.tags),
                             4'b0, 4'(build.cores)};
    expect_reg(R_ID, ID_VALUE, "ID");
    expect_reg(R_BUILD, build_word, "BUILD");
    expect_reg(R_CTRL, 0, "CTRL");
    expect_reg(R_STATUS, 4, "STATUS");
    expect_reg(R_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(R_SQ_SIZE, 6, "SQ_SIZE");
    expect_reg(R_CQ_SIZE, 6, "CQ_SIZE");
    expect_reg(R_SQ_HEAD, 0, "SQ_HEAD");
    expect_reg(R_CQ_TAIL, 0, "CQ_TAIL");
    expect_reg(R_CQ_PHASE, 1, "CQ_PHASE");
    expect_reg(R_ITER_DEFAULT, 8, "ITER_DEFAULT");
    expect_reg(R_ITER_MAX, 32, "ITER_MAX");
    expect_reg(R_TIMEOUT, 600000, "TIMEOUT");
    expect_reg(R_ERASED_THRESHOLD, 368, "ERASED_THRESHOLD");
    expect_reg(R_GARBAGE_THRESHOLD, 1900, "GARBAGE_THRESHOLD");
    expect_reg(R_WEIGHT_THRESHOLD1, 160, "WEIGHT_THRESHOLD1");
    expect_reg(R_WEIGHT_THRESHOLD2, 256, "WEIGHT_THRESHOLD2");
    expect_reg(R_WEIGHT_THRESHOLD3, 320, "WEIGHT_THRESHOLD3");
    expect_reg(R_RECIPE_VALID, 1, "RECIPE_VALID");
    expect_reg(R_FLASH_CREDITS, build.credits, "FLASH_CREDITS");
    expect_reg(R_SLOTS_FREE, build.slots, "SLOTS_FREE");
    expect_reg(R_CODE_STATUS, 0, "CODE_STATUS");
  endtask

  // model registers at their reset values
  function void model_defaults();
    void'(ks_reg_set(KS_REG_ERASED_THRESHOLD, 368));
    void'(ks_reg_set(KS_REG_GARBAGE_THRESHOLD, 1900));
    void'(ks_reg_set(KS_REG_WEIGHT_THRESHOLD1, 160));
    void'(ks_reg_set(KS_REG_WEIGHT_THRESHOLD2, 256));
    void'(ks_reg_set(KS_REG_WEIGHT_THRESHOLD3, 320));
    void'(ks_reg_set(KS_REG_ITER_MAX, 32));
    void'(ks_reg_set(KS_REG_ITER_DEFAULT, 8));
    void'(ks_reg_set(KS_REG_CAL_MIN_COUNT, 4096));
    void'(ks_reg_set(KS_REG_CAL_SCALE, 6));
    for (int c = 0; c < 32; c++) void'(ks_llr_table_default(c));
    for (int ch = 0; ch < 16; ch++) for (int d = 0; d < 8; d++) void'(ks_die_class_set(ch, d, 0));
    foreach (sb.recipe_offsets[r, p]) sb.recipe_offsets[r][p] = 0;
    sb.recipe_valid = 1;
    sb.track.die_class = '{default: 0};
    sb.track.params_written();
  endfunction

  task set_register(bit [15:0] addr, int value);
    int stored = value;
    write_ok(addr, value);
    if (addr == R_TIMEOUT && value < 64) stored = 64;
    if ((addr == R_ITER_MAX || addr == R_ITER_DEFAULT) && value[5:0] == 0) stored = 1;
    expect_reg(addr, stored, "register read back");
    case (addr)
      R_ERASED_THRESHOLD: void'(ks_reg_set(KS_REG_ERASED_THRESHOLD, value));
      R_GARBAGE_THRESHOLD: void'(ks_reg_set(KS_REG_GARBAGE_THRESHOLD, value));
      R_WEIGHT_THRESHOLD1: void'(ks_reg_set(KS_REG_WEIGHT_THRESHOLD1, value));
      R_WEIGHT_THRESHOLD2: void'(ks_reg_set(KS_REG_WEIGHT_THRESHOLD2, value));
      R_WEIGHT_THRESHOLD3: void'(ks_reg_set(KS_REG_WEIGHT_THRESHOLD3, value));
      R_ITER_MAX: void'(ks_reg_set(KS_REG_ITER_MAX, value));
      R_ITER_DEFAULT: void'(ks_reg_set(KS_REG_ITER_DEFAULT, value));
      R_TIMEOUT: begin
        timeout = value < 64 ? 64 : value;
        flash.timeout = timeout;
      end
      default: ;
    endcase
  endtask

  // code image through the window, then commit and wait for the result
  task load_code(int code_id, int slot);
    int version = current_version[code_id] ^ 1;
    int count = ks_code_image_word(slot, KS_IMG_COUNT) & 'h3FF;
    int expected = ks_code_commit(slot);
    bit [31:0] status;
    int waited = 0;

    write_ok(R_CODE_SELECT, code_id | (version << 4));
    write_ok(R_CODE_ADDR, KS_IMG_PARAM);
    write_ok(R_CODE_DATA, ks_code_image_word(slot, KS_IMG_PARAM));
    write_ok(R_CODE_DATA, ks_code_image_word(slot, KS_IMG_COUNT));
    write_ok(R_CODE_ADDR, KS_IMG_COLUMN_VIEW);
    for (int i = 0; i < count; i++) write_ok(R_CODE_DATA, ks_code_image_word(slot, KS_IMG_COLUMN_VIEW + i));
    write_ok(R_CODE_ADDR, KS_IMG_SCHEDULE);
    for (int i = 0; i < count; i++) write_ok(R_CODE_DATA, ks_code_image_word(slot, KS_IMG_SCHEDULE + i));
    write_ok(R_CODE_ADDR, KS_IMG_PARAM);
    expect_reg(R_CODE_DATA, ks_code_image_word(slot, KS_IMG_PARAM), "CODE_DATA readback");

    write_ok(R_CODE_COMMIT, 1);
    do begin
      read_ok(R_CODE_STATUS, status);
      waited++;
    end while (status[0] && waited < 400 && vif.rst_n);
    if (status[0]) tb_error($sformatf("code %0d commit still busy", code_id));
    if (status[7:4] != 4'(expected))
      tb_error($sformatf("code %0d commit result %0d, model gives %0d", code_id, status[7:4], expected));
    if (expected == 0) begin
      if (!status[8+2*code_id+version])
        tb_error($sformatf("code %0d version %0d not valid after commit", code_id, version));
      if (status[16+code_id] != version[0])
        tb_error($sformatf("code %0d current version %0d, expected %0d", code_id, status[16+code_id], version));
      current_version[code_id] = version;
      code_loaded[code_id] = 1;
      sb.code_slot[code_id] = slot;
      sb.code_valid[code_id] = 1;
    end
    write_ok(R_IRQ_STATUS, IRQ_CODE_COMMIT);
  endtask

  task program_recipe(int recipe, int pass, bit [23:0] offsets, bit relative = 0);
    write_ok(R_RECIPE_SELECT, recipe | (pass << 4));
    write_ok(R_RECIPE_DATA, {7'b0, relative, offsets});
    sb.recipe_offsets[recipe][pass] = {7'b0, relative, offsets};
  endtask

  task set_recipe_valid(int mask);
    write_ok(R_RECIPE_VALID, mask);
    sb.recipe_valid = mask;
  endtask

  task set_die_class(int channel, int die, int die_class);
    write_ok(R_DIE_CLASS + 16'(4 * (8 * channel + die)), die_class);
    void'(ks_die_class_set(channel, die, die_class));
    sb.track.die_class[8 * channel + die] = die_class;
  endtask

  // one class through the shadow tables and a swap
  task set_llr_class(int die_class, int entries[8]);
    bit [31:0] word0 = 0;
    bit [31:0] word1 = 0;
    bit [31:0] status;
    int waited = 0;
    for (int e = 0; e < 4; e++) begin
      word0[8*e+:7] = 7'(entries[e]);
      word1[8*e+:7] = 7'(entries[e+4]);
    end
    write_ok(R_LLR_LOCK, 1);
    expect_reg(R_LLR_LOCK, 1, "LLR_LOCK");
    write_ok(R_LLR_DATA0, word0);
    write_ok(R_LLR_DATA1, word1);
    write_ok(R_LLR_CLASS, die_class);
    write_ok(R_LLR_SWAP, 1);
    do begin
      read_ok(R_LLR_STATUS, status);
      waited++;
    end while (status[0] && waited < 2000 && vif.rst_n);
    if (status[0]) tb_error("LLR swap still pending");
    write_ok(R_LLR_READ_SELECT, die_class);
    expect_reg(R_LLR_READ0, word0, "LLR_READ0");
    expect_reg(R_LLR_READ1, word1, "LLR_READ1");
    for (int e = 0; e < 8; e++) void'(ks_llr_table_set(die_class, e, entries[e]));
  endtask

  task setup_rings(longint unsigned sq, int sq_log, longint unsigned cq, int cq_log);
    sq_base = sq;
    cq_base = cq;
    sq_size = 1 << sq_log;
    cq_size = 1 << cq_log;
    mem.fill(cq_base, 32 * cq_size, 0);
    write_ok(R_CTRL, 0);
    write_ok(R_SQ_BASE_LO, sq[31:0]);
    write_ok(R_SQ_BASE_HI, sq[63:32]);
    write_ok(R_SQ_SIZE, sq_log);
    write_ok(R_CQ_BASE_LO, cq[31:0]);
    write_ok(R_CQ_BASE_HI, cq[63:32]);
    write_ok(R_CQ_SIZE, cq_log);
    sq_tail = 0;
    sq_head = 0;
    cq_head = 0;
    cq_phase = 1;
    sb.ring_config(cq, cq_size);
    expect_reg(R_CQ_PHASE, 1, "CQ_PHASE after ring setup");
    expect_reg(R_CQ_TAIL, 0, "CQ_TAIL after ring setup");
    expect_reg(R_SQ_HEAD, 0, "SQ_HEAD after ring setup");
    irq_enable = IRQ_COMPLETION | IRQ_FETCH_ERROR | IRQ_COMPLETION_ERROR;
    write_ok(R_IRQ_ENABLE, irq_enable);
    sb.irq_completion_enabled = 1;
    write_ok(R_CTRL, 3);
  endtask

  // descriptors go into the ring first, then one tail write
  task submit(ks_job jobs[$]);
    foreach (jobs[i]) begin
      bit [7:0] bytes[64];
      while (((sq_tail + 1) % sq_size) == sq_head && vif.rst_n) begin
        bit [31:0] head;
        write_ok(R_SQ_TAIL, sq_tail);
        read_ok(R_SQ_HEAD, head);
        sq_head = head;
        if (((sq_tail + 1) % sq_size) == sq_head) repeat (50) @(posedge vif.clk);
      end
      jobs[i].descriptor(bytes);
      foreach (bytes[b]) mem.write_byte(sq_base + 64 * sq_tail + b, bytes[b]);
      jobs[i].sq_index = sq_tail;
      sb.on_submit(jobs[i]);
      sq_tail = (sq_tail + 1) % sq_size;
    end
    write_ok(R_SQ_TAIL, sq_tail);
  endtask

  task submit_one(ks_job job);
    ks_job jobs[$];
    jobs.push_back(job);
    submit(jobs);
  endtask

  function bit [255:0] ring_entry(int index);
    return mem.read_line(cq_base + 32 * index);
  endfunction

  // completion entries whose phase bit shows a new lap
  task reap(output int count);
    bit [255:0] entry = ring_entry(cq_head);
    count = 0;
    while (entry[24] == cq_phase[0]) begin
      sb.on_reap(cq_head, entry);
      cq_head++;
      count++;
      reaped++;
      if (cq_head == cq_size) begin
        cq_head = 0;
        cq_phase ^= 1;
      end
      entry = ring_entry(cq_head);
    end
  endtask

  task advance_head();
    sb.cq_head_written = cq_head;
    write_ok(R_CQ_HEAD, cq_head);
  endtask

  task service_interrupt();
    bit [31:0] status;
    read_ok(R_IRQ_STATUS, status);
    for (int b = 0; b < 5; b++) irq_seen[b] += status[b];
    if (status[1]) tb_error("fetch error interrupt");
    if (status[2]) tb_error("completion error interrupt");
    if (status != 0) write_ok(R_IRQ_STATUS, status);
  endtask

  task reaper();
    reaper_on = 1;
    while (reaper_on) begin
      int count;
      int waited = 0;
      reaper_idle = 1;
      while (!vif.irq && waited < reap_interval && reaper_on) begin
        @(posedge vif.clk);
        waited++;
      end
      if (!reaper_on || !vif.rst_n) break;
      reaper_idle = 0;
      if (vif.irq) service_interrupt();
      reap(count);
      if (count > 0 && !cq_hold) advance_head();
    end
    reaper_idle = 1;
  endtask

  task stop_reaper();
    reaper_on = 0;
    while (!reaper_idle) @(posedge vif.clk);
  endtask
endclass
