class ks_rule_tests extends ks_largest_tests;
  localparam int SLOT_OVERLAP = 7;
  localparam int KS_TEST_OVERLAP = 7;

  typedef struct {
    bit [15:0] addr;
    bit [31:0] mask;
  } field_t;

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  virtual task run_more(string name, output bit found);
    found = 1;
    case (name)
      "csr_unaligned": csr_unaligned();
      "csr_read_write": csr_read_write();
      "exokay": exokay();
      "budget_hold": budget_hold();
      "cq_move": cq_move();
      "reset_decode": reset_decode();
      default: super.run_more(name, found);
    endcase
  endtask

  task expect_access(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    int resp;
    fw.read(addr, data, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("%s: read at %h gets response %0d", what, addr, resp));
    else if (data !== expected) tb_error($sformatf("%s: read at %h gives %h, expected %h", what, addr, data, expected));
  endtask

  task expect_write(bit [15:0] addr, bit [31:0] data, string what);
    int resp;
    fw.write(addr, data, resp);
    if (resp != RESP_OKAY) tb_error($sformatf("%s: write of %h at %h gets response %0d", what, data, addr, resp));
  endtask

  function bit [31:0] unaligned_value(int reg_index, int low, bit [31:0] mask);
    bit [31:0] value = (32'hA5C3_9E47 + 32'(low) * 32'h1357_9BDF + 32'(reg_index) * 32'h0246_8ACF) & mask;
    if (reg_index == 0 && low == 1) value = 32'h9;
    if (value == 0) value = mask & (~mask + 1);
    return value;
  endfunction

  // Writable registers of regions 0x0 to 0x4 written at each address with bits 1:0 set and read
  // at the other addresses of the word, and a read-only one of region 0x5.
  task csr_unaligned();
    field_t fields[$];
    ks_job job;
    fields.push_back('{R_IRQ_ENABLE, 32'h1F});
    fields.push_back('{R_TIMEOUT, 32'hFFFF_FF00});
    fields.push_back('{R_ITER_DEFAULT, 32'h3F});
    fields.push_back('{R_CODE_ADDR, 32'hFFF});
    fields.push_back('{R_CODE_SELECT, 32'h13});
    fields.push_back('{R_LLR_READ_SELECT, 32'h11F});
    fields.push_back('{R_RECIPE_VALID, 32'hFFFF});
    fields.push_back('{R_RECIPE_SELECT, 32'h7F});
    fields.push_back('{R_DIE_CLASS + 16'(4 * 37), 32'h1F});
    fields.push_back('{R_CAL_MIN_COUNT, 32'hFFFF_FFFF});
    fields.push_back('{R_TRACK_SELECT, 32'h1F});
    env.bring_up(0, 1);
    fw.stop_reaper();

    foreach (fields[i]) begin
      for (int low = 1; low <= 3; low++) begin
        bit [31:0] value = unaligned_value(i, low, fields[i].mask);
        bit [15:0] addr = fields[i].addr | 16'(low);
        string what = $sformatf("register %h written at %h", fields[i].addr, addr);
        expect_write(addr, value, what);
        expect_access(addr, value, what);
        expect_access(fields[i].addr | 16'(low % 3 + 1), value, what);
        expect_access(fields[i].addr, value, what);
      end
    end

    // read-only registers
    for (int low = 1; low <= 3; low++) begin
      expect_access(R_ID | 16'(low), ID_VALUE, "ID");
      expect_access(R_SLOTS_FREE | 16'(low), env.build.slots, "SLOTS_FREE");
      expect_write(R_SLOTS_FREE | 16'(low), 32'h5A, "SLOTS_FREE");
      expect_access(R_SLOTS_FREE, env.build.slots, "SLOTS_FREE after a write");
    end
    sb.hit("csr access with address bits 1:0 set");

    // back to the values that the model and the flash back end hold
    fw.write_ok(R_IRQ_ENABLE, fw.irq_enable);
    fw.write_ok(R_TIMEOUT, fw.timeout);
    fw.write_ok(R_ITER_DEFAULT, 8);
    fw.write_ok(R_RECIPE_VALID, sb.recipe_valid);
    fw.write_ok(R_DIE_CLASS + 16'(4 * 37), 0);
    fw.write_ok(R_CAL_MIN_COUNT, 4096);
    fw.write_ok(R_TRACK_SELECT, 0);
    fw.write_ok(R_LLR_READ_SELECT, 0);
    fw.write_ok(R_RECIPE_SELECT, 0);
    fork
      fw.reaper();
    join_none

    job = env.new_job(9, 1);
    fw.submit_one(job);
    env.wait_done();
    expect_status(job, ST_CORRECTED);
    require({"csr access with address bits 1:0 set", "status 0"});
    env.check_counters();
  endtask

  // A read and a write offered together, the write's address and data aw_delay and w_delay
  // cycles after the read's address. Returns the cycles of the three address and data handshakes,
  // counted from the first cycle of the read address.
  task read_meets_write(bit [15:0] read_addr, bit [15:0] write_addr, bit [31:0] data, int aw_delay, int w_delay,
                        output bit [31:0] read_data, output int read_resp, output int write_resp,
                        output int ar_at, output int aw_at, output int w_at);
    virtual ks_tb_if vif = env.vif;
    int count = 0;
    fw.lock();
    read_resp = -1;
    write_resp = -1;
    ar_at = -1;
    aw_at = -1;
    w_at = -1;
    read_data = 0;
    vif.csr_rready <= 1;
    vif.csr_bready <= 1;
    while ((read_resp < 0 || write_resp < 0) && count < 200) begin
      if (count == 0) begin
        vif.csr_arvalid <= 1;
        vif.csr_araddr <= read_addr;
      end
      if (count == aw_delay) begin
        vif.csr_awvalid <= 1;
        vif.csr_awaddr <= write_addr;
      end
      if (count == w_delay) begin
        vif.csr_wvalid <= 1;
        vif.csr_wdata <= data;
        vif.csr_wstrb <= 4'hF;
      end
      @(posedge vif.clk);
      if (vif.csr_arvalid && vif.csr_arready) begin
        ar_at = count;
        vif.csr_arvalid <= 0;
      end
      if (vif.csr_awvalid && vif.csr_awready) begin
        aw_at = count;
        vif.csr_awvalid <= 0;
      end
      if (vif.csr_wvalid && vif.csr_wready) begin
        w_at = count;
        vif.csr_wvalid <= 0;
      end
      if (vif.csr_rvalid && vif.csr_rready) begin
        read_data = vif.csr_rdata;
        read_resp = vif.csr_rresp;
      end
      if (vif.csr_bvalid && vif.csr_bready) write_resp = vif.csr_bresp;
      count++;
    end
    fw.idle_csr();
    fw.csr_busy = 0;
  endtask

  // Reads of regions 0x1 to 0x5 met by writes whose address and data follow the read's address
  // by 0 to 2 cycles, each write's data differing from the one before it.
  task csr_read_write();
    field_t reads[$];
    field_t writes[$];
    bit [31:0] last_data = 0;
    int serial = 0;
    int close_writes = 0;
    ks_job job;
    reads.push_back('{R_CODE_STATUS, 32'hFFFF_FFFF});
    reads.push_back('{R_LLR_READ_SELECT, 32'hFFFF_FFFF});
    reads.push_back('{R_RECIPE_VALID, 32'hFFFF_FFFF});
    reads.push_back('{R_CAL_SCALE, 32'hFFFF_FFFF});
    reads.push_back('{R_SLOTS_FREE, 32'hFFFF_FFFF});
    writes.push_back('{R_CODE_ADDR, 32'hFFF});
    writes.push_back('{R_DIE_CLASS + 16'(4 * 21), 32'h1F});
    writes.push_back('{R_TRACK_SELECT, 32'h1F});
    writes.push_back('{R_IRQ_ENABLE, 32'h1F});
    writes.push_back('{R_LLR_READ_SELECT, 32'h11F});
    env.bring_up(0, 1);
    fw.stop_reaper();
    fw.write_ok(R_LLR_READ_SELECT, 3);

    foreach (reads[r]) begin
      foreach (writes[w]) begin
        for (int delay = 0; delay < 9; delay++) begin
          bit [31:0] expected;
          bit [31:0] read_data;
          bit [31:0] data;
          int read_resp;
          int write_resp;
          int ar_at;
          int aw_at;
          int w_at;
          string what;
          // a write to the register being read would make the read value depend on the order
          if (reads[r].addr == writes[w].addr) continue;
          fw.read_ok(reads[r].addr, expected);
          do begin
            serial++;
            data = 32'h3C00_0000 ^ (32'(serial) * 32'h0001_0F63);
          end while (data == last_data || (data & writes[w].mask) == 0);
          last_data = data;
          what = $sformatf("read of %h with a write of %h to %h offered %0d and %0d cycles later", reads[r].addr,
                           data, writes[w].addr, delay / 3, delay % 3);
          read_meets_write(reads[r].addr, writes[w].addr, data, delay / 3, delay % 3, read_data, read_resp,
                           write_resp, ar_at, aw_at, w_at);
          if (read_resp != RESP_OKAY || write_resp != RESP_OKAY)
            tb_error($sformatf("%s: responses %0d and %0d", what, read_resp, write_resp));
          if (read_data !== expected) tb_error($sformatf("%s: read gives %h, expected %h", what, read_data, expected));
          fw.expect_reg(writes[w].addr, data & writes[w].mask, what);
          if (ar_at >= 0 && aw_at >= ar_at && w_at >= ar_at && aw_at <= ar_at + 2 && w_at <= ar_at + 2 &&
              (aw_at > ar_at || w_at > ar_at)) begin
            close_writes++;
            sb.hit("csr write taken within two cycles of a read");
          end
        end
      end
    end
    $display("csr_read_write: %0d of the writes had address and data taken within two cycles after the read's address",
             close_writes);

    fw.write_ok(R_DIE_CLASS + 16'(4 * 21), 0);
    fw.write_ok(R_TRACK_SELECT, 0);
    fw.write_ok(R_LLR_READ_SELECT, 0);
    fw.write_ok(R_IRQ_ENABLE, fw.irq_enable);
    fork
      fw.reaper();
    join_none
    job = env.new_job(4, 1);
    fw.submit_one(job);
    env.wait_done();
    expect_status(job, ST_CORRECTED);
    require({"status 0"});
    env.check_counters();
  endtask

  // Two jobs, each checked as corrected, with nothing halted and every completion counted
  task exokay_round(string what);
    ks_job jobs[$];
    bit [31:0] value;
    for (int i = 0; i < 2; i++) jobs.push_back(env.new_job(free_tag_except(jobs), 1));
    fw.submit(jobs);
    env.wait_done(40000);
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    while (mem.b_pending.size() != 0 || mem.b_driving) @(posedge env.vif.clk);
    repeat (20) @(posedge env.vif.clk);
    fw.read_ok(R_STATUS, value);
    if (value[1:0] != 0) tb_error($sformatf("%s: STATUS %h, a ring halted", what, value));
    fw.expect_reg(R_JOBS_COMPLETED, sb.completions, $sformatf("JOBS_COMPLETED with %s", what));
    sb.hit(what);
  endtask

  task exokay();
    env.bring_up(0, 1);
    mem.exokay_descriptor = 1;
    exokay_round("descriptor reads answered EXOKAY");
    mem.exokay_descriptor = 0;
    mem.exokay_completion = 1;
    exokay_round("completion writes answered EXOKAY");
    mem.exokay_completion = 0;
    mem.exokay_data = 1;
    exokay_round("data writes answered EXOKAY");
    mem.exokay_data = 0;
    require({"descriptor reads answered EXOKAY", "completion writes answered EXOKAY", "data writes answered EXOKAY",
             "status 0"});
    env.check_counters();
  endtask

  // One job on random data, whose senses take 600 cycles. ITER_MAX is lowered to 10 about 100
  // cycles after the job's first sense request, before any of its packets.
  task budget_round(int field, int expected, bit lower);
    ks_job job = env.new_job(free_tag(), 1);
    longint unsigned start;
    job.iterations = field;
    job.channel_kind = KS_CH_MISDIRECTED;
    for (int r = 0; r < 2; r++) flash.die_sense_delay[job.channel[r] * 8 + job.die[r]] = 600;
    fw.submit_one(job);
    if (lower) begin
      start = cycle;
      while (job.sense_count[0] + job.sense_count[1] == 0 && cycle - start < 5000) @(posedge env.vif.clk);
      repeat (100) @(posedge env.vif.clk);
      fw.set_register(R_ITER_MAX, 10);
      if (job.sense_count[0] + job.sense_count[1] == 0 || job.end_cycle[0] != 0 || job.end_cycle[1] != 0)
        tb_error($sformatf("%s: ITER_MAX written outside the wait for its senses", job.name()));
    end
    env.wait_done();
    flash.die_sense_delay.delete();
    if (ks_job_field(job.model, KS_JF_ITERATIONS) != expected)
      tb_error($sformatf("%s: the model gives %0d iterations, the test was built for %0d", job.name(),
                         ks_job_field(job.model, KS_JF_ITERATIONS), expected));
    else if (lower) sb.hit("ITER_MAX lowered while a job waits for its senses");
  endtask

  task budget_hold();
    env.bring_up(0, 1);
    fw.set_register(R_ITER_DEFAULT, 30);
    fw.set_register(R_ITER_MAX, 63);
    budget_round(40, 40, 1);
    fw.set_register(R_ITER_MAX, 63);
    budget_round(0, 30, 1);

    // the default is clamped like the field
    fw.set_register(R_ITER_MAX, 20);
    budget_round(0, 20, 0);
    require({"ITER_MAX lowered while a job waits for its senses"});
    env.check_counters();
  endtask

  // completions written before the halt, wherever they lie
  task consume_written(output int count);
    int indices[$];
    foreach (sb.written[index]) if (!(index inside {sb.failed_index})) indices.push_back(index);
    foreach (indices[i]) begin
      sb.on_reap(indices[i], fw.ring_entry(indices[i]));
      fw.reaped++;
    end
    count = indices.size();
  endtask

  // The ring holds 2**ring_log entries and takes earlier completions first, so that the failed
  // entry has their index and phase. The first completion write of the jobs then gets SLVERR, and
  // firmware moves the ring to a ring of 2**moved_log entries before HALT_CLEAR bit 1.
  task move_round(int ring_log, int earlier, int count, int moved_log, longint unsigned moved_base);
    ks_job jobs[$];
    bit [31:0] value;
    longint unsigned start;
    int failed_index;
    int failed_phase;
    int consumed;

    fw.stop_reaper();
    fw.write_ok(R_CTRL, 0);
    fw.write_ok(R_SQ_TAIL, 0);
    fw.write_ok(R_CQ_HEAD, 0);
    sb.cq_head_written = 0;
    fw.setup_rings(env.sq_base, 5, env.cq_base, ring_log);
    fork
      fw.reaper();
    join_none
    for (int i = 0; i < earlier; i++) jobs.push_back(env.new_job(i + 1, 1));
    if (earlier > 0) fw.submit(jobs);
    env.wait_done(40000);

    // first completion write refused, interrupts masked
    fw.stop_reaper();
    fw.write_ok(R_IRQ_ENABLE, 0);
    sb.irq_completion_enabled = 0;
    failed_index = sb.cq_tail;
    failed_phase = sb.cq_phase;
    mem.write_error[(env.cq_base >> 5) + failed_index] = 1;
    jobs.delete();
    for (int i = 0; i < count; i++) jobs.push_back(env.new_job(i + 1, 1));
    fw.submit(jobs);
    start = cycle;
    while (sb.failed_index.size() == 0 && cycle - start < 60000) @(posedge env.vif.clk);
    if (sb.failed_index.size() == 0) begin
      tb_error("no completion write failed");
      env.finish();
    end
    fw.read_ok(R_STATUS, value);
    if (!value[1]) tb_error($sformatf("STATUS %h, CQ_HALTED not set after a failed completion write", value));
    fw.read_ok(R_IRQ_STATUS, value);
    if (!value[2]) tb_error($sformatf("IRQ_STATUS %h, COMPLETION_ERROR not set", value));

    // every job's data and every completion write answered, then what was written is consumed
    start = cycle;
    while (!data_acked(jobs) && cycle - start < 60000) @(posedge env.vif.clk);
    if (!data_acked(jobs)) tb_error("data of the jobs behind the halt not written");
    while (sb.posted_index.size() != 0 || mem.b_pending.size() != 0 || mem.b_driving) @(posedge env.vif.clk);
    repeat (50) @(posedge env.vif.clk);
    consume_written(consumed);
    $display("[%0d] cq_move: entry %0d of phase %0d failed, %0d entries failed, %0d written before the halt", cycle,
             failed_index, failed_phase, sb.failed_index.size(), consumed);
    mem.write_error.delete();
    fw.write_ok(R_IRQ_STATUS, '1);

    // the completion ring moved while posting is halted
    fw.write_ok(R_CTRL, 1);
    mem.fill(moved_base, 32 << moved_log, 0);
    fw.write_ok(R_CQ_BASE_LO, moved_base[31:0]);
    fw.write_ok(R_CQ_BASE_HI, moved_base[63:32]);
    fw.write_ok(R_CQ_SIZE, moved_log);
    fw.write_ok(R_CQ_HEAD, 0);
    fw.cq_base = moved_base;
    fw.cq_size = 1 << moved_log;
    fw.cq_head = 0;
    fw.cq_phase = 1;
    sb.ring_config(moved_base, 1 << moved_log);
    fw.expect_reg(R_CQ_TAIL, 0, "CQ_TAIL after the ring moved");
    fw.expect_reg(R_CQ_PHASE, 1, "CQ_PHASE after the ring moved");
    fw.write_ok(R_IRQ_ENABLE, fw.irq_enable);
    sb.irq_completion_enabled = 1;
    sb.retry_open = 1;
    fw.write_ok(R_HALT_CLEAR, 2);
    fw.write_ok(R_CTRL, 3);
    fork
      fw.reaper();
    join_none
    env.wait_done(40000);
    while (sb.posted_index.size() != 0) @(posedge env.vif.clk);
    if (sb.failed_index.size() != 0) tb_error($sformatf("%0d failed entries never written again", sb.failed_index.size()));
    fw.read_ok(R_STATUS, value);
    if (value[1]) tb_error($sformatf("STATUS %h, CQ_HALTED still set after HALT_CLEAR", value));
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
  endtask

  // A ring of 8 moved to a new ring of 8 with its entry 0 failed, then a ring of 4 whose entry 2
  // of the second lap (phase 0) fails, moved to a ring of 2 in which that index does not exist.
  task cq_move();
    ring_bring_up(5, 3);
    move_round(3, 0, 6, 3, env.cq_base + 'h4_0000);
    move_round(2, 6, 4, 1, env.cq_base + 'h8_0000);
    require({"completion write failed", "failed completion written to a moved ring", "completion ring wrap"});
    env.check_counters();
  endtask

  // Resets of two and one cycles while a decode runs its whole budget of 30 iterations on random
  // data, on a code of Z 128, Mb 4 and Nb 20. The block is brought up again after each without a
  // further reset, and jobs after the last one are compared with the model.
  task reset_decode();
    ks_job jobs[$];
    env.bring_up(0, 0);
    if (ks_code_make_test(SLOT_OVERLAP, KS_TEST_OVERLAP, 1) != 0 || ks_code_param(SLOT_OVERLAP, KS_P_NB) != 20)
      tb_error("reset_decode: the model refused its code");
    fw.load_code(1, SLOT_OVERLAP);
    for (int round = 0; round < 10; round++) begin
      ks_job job = env.new_job(round + 1, 1);
      longint unsigned start = cycle;
      int length = round % 2 == 0 ? 2 : 1;
      int wait_cycles = env.rng.range(100, 300);
      job.iterations = 30;
      job.channel_kind = KS_CH_MISDIRECTED;
      fw.submit_one(job);
      while ((job.end_cycle[0] == 0 || job.end_cycle[1] == 0) && !job.completed && cycle - start < 20000)
        @(posedge env.vif.clk);
      repeat (wait_cycles) @(posedge env.vif.clk);
      if (job.completed || job.end_cycle[0] == 0 || job.end_cycle[1] == 0)
        tb_error($sformatf("round %0d: no decode in flight at the reset", round));
      $display("[%0d] reset of %0d cycles %0d cycles after the packets of %s ended", cycle, length, wait_cycles,
               job.name());
      env.reset(length);
      sb.accepted = 0;
      sb.rejected = 0;
      sb.completions = 0;
      repeat (20) @(posedge env.vif.clk);
      fw.check_reset_values();
      fw.model_defaults();
      fw.load_code(1, SLOT_OVERLAP);
      fw.setup_rings(env.sq_base, 5, env.cq_base, 5);
      fork
        fw.reaper();
      join_none
    end

    for (int i = 0; i < 3; i++) jobs.push_back(env.new_job(i + 1, 1));
    fw.submit(jobs);
    env.wait_done();
    foreach (jobs[i]) expect_status(jobs[i], ST_CORRECTED);
    require({"job dropped by reset", "status 0"});
    env.check_counters();
  endtask
endclass
