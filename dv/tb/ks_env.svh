class ks_env;
  virtual ks_tb_if vif;
  build_t build;
  string test_name;
  longint unsigned seed;
  longint unsigned max_cycles;
  ks_random rng;

  ks_host_memory mem;
  ks_flash_backend flash;
  ks_firmware fw;
  ks_scoreboard sb;

  // host memory map
  longint unsigned sq_base = 64'h0000_0001_0000_0000;
  longint unsigned cq_base = 64'h0000_0001_0010_0000;
  longint unsigned data_base = 64'h0000_0002_0000_0000;
  longint unsigned data_next;

  int next_seed = 1;
  bit clock_running;

  function new(virtual ks_tb_if bus, build_t build_value, string name, longint unsigned seed_value,
               longint unsigned cycles);
    vif = bus;
    build = build_value;
    test_name = name;
    seed = seed_value;
    max_cycles = cycles;
    rng = new(seed * 31 + 5);
    sb = new(build);
    mem = new(bus, seed * 31 + 7);
    flash = new(bus, build, seed * 31 + 11);
    fw = new(bus, build, seed * 31 + 13);
    mem.sb = sb;
    sb.mem = mem;
    sb.flash = flash;
    flash.sb = sb;
    fw.mem = mem;
    fw.sb = sb;
    fw.flash = flash;
    data_next = data_base;
  endfunction

  task clock_loop();
    clock_running = 1;
    forever begin
      @(posedge vif.clk);
      cycle++;
      mem.tick();
      flash.tick();
      sb.tick(vif.irq);
      if (cycle >= max_cycles) begin
        sb.report();
        $fatal(1, "FAIL %s watchdog: %0d cycles", test_name, cycle);
      end
    end
  endtask

  function void drive_idle();
    fw.idle_csr();
    vif.csr_awaddr <= 0;
    vif.csr_wdata <= 0;
    vif.csr_wstrb <= 0;
    vif.csr_araddr <= 0;
    vif.m_awready <= 0;
    vif.m_wready <= 0;
    vif.m_arready <= 0;
    vif.m_bvalid <= 0;
    vif.m_bid <= 0;
    vif.m_bresp <= 0;
    vif.m_rvalid <= 0;
    vif.m_rid <= 0;
    vif.m_rdata <= 0;
    vif.m_rresp <= 0;
    vif.m_rlast <= 0;
    vif.freq_ready <= 0;
    vif.fcredit <= 0;
    vif.fresp_valid <= 0;
    vif.fresp_id <= 0;
    vif.fresp_status <= 0;
    vif.s_tvalid <= '0;
    vif.s_tdata <= '0;
    vif.s_tlast <= '0;
    vif.s_tuser <= '0;
  endfunction

  task start();
    vif.rst_n <= 0;
    drive_idle();
    fork
      clock_loop();
    join_none
  endtask

  task reset(int cycles = 8);
    fw.stop_reaper();
    vif.rst_n <= 0;
    repeat (cycles) @(posedge vif.clk);
    sb.on_reset();
    fw.forget();
    fw.idle_csr();
    vif.rst_n <= 1;
    @(posedge vif.clk);
  endtask

  function longint unsigned alloc_dest(int bytes, bit cross_4k = 0);
    longint unsigned dest;
    if (cross_4k) data_next = ((data_next + 4095) & ~64'hFFF) + 4096 - 32 * rng.range(1, 3);
    dest = data_next;
    data_next += (bytes + 4095) & ~'hFFF;
    if (!cross_4k) data_next += 32 * rng.range(0, 4);
    data_next = (data_next + 31) & ~64'h1F;
    mem.fill(dest, bytes, 8'hA5);
    return dest;
  endfunction

  // a valid job with replicas on distinct channels and its own destination
  function ks_job new_job(int tag, int code_id);
    ks_job job = new(tag);
    int bytes = ks_code_param(sb.code_slot[code_id], KS_P_DATA_BYTES);
    job.code_id = code_id;
    job.recipe = 0;
    job.passes = 1;
    job.iterations = 0;
    job.channel[0] = rng.range(0, 15);
    job.channel[1] = (job.channel[0] + rng.range(1, 15)) % 16;
    for (int r = 0; r < 2; r++) begin
      job.die[r] = rng.range(0, 7);
      job.block[r] = rng.range(0, 4095);
      job.page[r] = rng.range(0, 255);
    end
    job.dest = alloc_dest(bytes > 0 ? bytes : 4096, rng.chance(25));
    job.seed = seed * 1000003 + next_seed++;
    job.reserved_fill = 8'(rng.word());
    job.channel_kind = KS_CH_AWGN;
    job.snr_mdb = 9000;
    return job;
  endfunction

  // standard bring-up: reset, registers, codes and rings
  task bring_up(bit default_code, bit test_code);
    reset(10);
    fw.check_reset_values();
    fw.model_defaults();
    if (test_code) begin
      void'(ks_code_make_test(2, KS_TEST_SMALL, 1));
      fw.load_code(1, 2);
    end
    if (default_code) begin
      void'(ks_code_load_default(0));
      fw.load_code(0, 0);
    end
    fw.setup_rings(sq_base, 5, cq_base, 5);
    fork
      fw.reaper();
    join_none
  endtask

  // a hang ends the test at once, so the suite stays short
  task wait_done(longint unsigned limit = 200000);
    longint unsigned start = cycle;
    while (sb.outstanding() > 0 && cycle - start < limit) @(posedge vif.clk);
    while (fw.reaped < sb.completions && cycle - start < limit) @(posedge vif.clk);
    if (sb.outstanding() > 0) begin
      tb_error($sformatf("%0d jobs still outstanding after %0d cycles", sb.outstanding(), limit));
      finish();
    end
  endtask

  task check_counters();
    bit [31:0] value;
    while (mem.b_pending.size() != 0 || mem.b_driving) @(posedge vif.clk);
    repeat (20) @(posedge vif.clk);
    fw.read_ok(R_JOBS_ACCEPTED, value);
    if (value != sb.accepted) tb_error($sformatf("JOBS_ACCEPTED %0d, expected %0d", value, sb.accepted));
    fw.read_ok(R_JOBS_REJECTED, value);
    if (value != sb.rejected) tb_error($sformatf("JOBS_REJECTED %0d, expected %0d", value, sb.rejected));
    fw.read_ok(R_JOBS_COMPLETED, value);
    if (value != sb.completions)
      tb_error($sformatf("JOBS_COMPLETED %0d, expected %0d", value, sb.completions));
    fw.read_ok(R_SHORT_PACKETS, value);
    if (value != flash.short_sent)
      tb_error($sformatf("SHORT_PACKETS %0d, expected %0d", value, flash.short_sent));
    fw.read_ok(R_LONG_PACKETS, value);
    if (value != flash.long_sent)
      tb_error($sformatf("LONG_PACKETS %0d, expected %0d", value, flash.long_sent));
    fw.read_ok(R_DROPPED_PACKETS, value);
    if (value != flash.dropped_expected)
      tb_error($sformatf("DROPPED_PACKETS %0d, expected %0d", value, flash.dropped_expected));
    fw.read_ok(R_LATE_RESPONSES, value);
    if (value != flash.late_responses_sent)
      tb_error($sformatf("LATE_RESPONSES %0d, expected %0d", value, flash.late_responses_sent));
    fw.read_ok(R_TIMEOUTS, value);
    if (value != flash.timeouts_expected)
      tb_error($sformatf("TIMEOUTS %0d, expected %0d", value, flash.timeouts_expected));
    fw.read_ok(R_STATUS, value);
    if (value[2] != 1) tb_error($sformatf("STATUS %h, expected IDLE with no job in flight", value));
    fw.read_ok(R_CQ_TAIL, value);
    if (value != sb.cq_tail) tb_error($sformatf("CQ_TAIL %0d, expected %0d", value, sb.cq_tail));
    fw.read_ok(R_SQ_HEAD, value);
    if (value != fw.sq_tail) tb_error($sformatf("SQ_HEAD %0d, expected %0d", value, fw.sq_tail));
    fw.read_ok(R_SLOTS_FREE, value);
    if (value != build.slots) tb_error($sformatf("SLOTS_FREE %0d with no job in flight", value));
    while (flash.credit_due.size() != 0) @(posedge vif.clk);
    repeat (4) @(posedge vif.clk);
    fw.read_ok(R_FLASH_CREDITS, value);
    if (value != flash.dut_credits || flash.credit_due.size() != 0)
      tb_error($sformatf("FLASH_CREDITS %0d, testbench counts %0d with %0d returns pending", value,
                         flash.dut_credits, flash.credit_due.size()));
  endtask

  // Every load of the run must end where the read rule puts it and write one word for each read.
  // A load meets the calibration reads presented from its first read to the cycle before its last
  // take.
  function void check_load_rule();
    bit presented[longint unsigned];
    int wrong = 0;
    int met = 0;
    int first = 0;
    longint unsigned longest = 0;
    if (load_records.size() == 0) return;
    if (probe_period == 0) begin
      tb_error("the mapper probe measured no clock period");
      return;
    end
    foreach (cal_reads[i]) presented[cal_reads[i].time_seen] = 1;
    foreach (load_records[i]) begin
      load_record_t load = load_records[i];
      longint unsigned taken = load_last_take(load, presented);
      longint unsigned rule_end = taken + (READ_LATENCY + 2) * probe_period;
      while (first < cal_reads.size() && cal_reads[first].time_seen < load.first_read) first++;
      if (first < cal_reads.size() && cal_reads[first].time_seen < taken) met++;
      if (load.cycles > longest) longest = load.cycles;
      if (load.finish != rule_end || load.columns != load.reads.size()) begin
        if (wrong < 8)
          tb_error($sformatf("load %0d of slot %0d: %0d reads, %0d words and %0d cycles, the read rule gives %0d cycles",
                             i, load.slot, load.reads.size(), load.columns, load.cycles,
                             (rule_end - load.start) / probe_period));
        wrong++;
      end
    end
    if (wrong > 8) tb_error($sformatf("%0d loads differ from the read rule", wrong));
    $display("loads: %0d loads, %0d met calibration reads, longest %0d cycles, %0d calibration reads",
             load_records.size(), met, longest, cal_reads.size());
  endfunction

  // Every completion of a status that the block decides, and every corrected or miscorrected
  // decode behind one, must have met its checker, so that no checker passes a test unexercised.
  // A reset can drop decided completions, so the checkers may count more than the ring holds.
  function void check_status_checks();
    int corrected = sb.hits("status 0") + sb.hits("status 1") + sb.hits("status 5");
    if (!status_checkers_bound) return;
    foreach (DECIDED_STATUS[i]) begin
      int posted = sb.hits($sformatf("status %0d", DECIDED_STATUS[i]));
      if (status_check_count(status_check_e'(i)) < posted)
        tb_error($sformatf("the status checker saw %0d completions of status %0d, the ring holds %0d",
                           status_check_count(status_check_e'(i)), DECIDED_STATUS[i], posted));
    end
    if (status_check_count(CHECK_CORRECTED_RESULT) < corrected)
      tb_error($sformatf("the result checker saw %0d corrected decodes, the ring holds %0d of them",
                         status_check_count(CHECK_CORRECTED_RESULT), corrected));
    if (status_check_count(CHECK_CONVERGED_STOP) < corrected)
      tb_error($sformatf("the stop checkers saw %0d converged decodes, the ring holds %0d of them",
                         status_check_count(CHECK_CONVERGED_STOP), corrected));
    if (status_check_count(CHECK_MISCORRECTED_RESULT) < sb.hits("crc failure flagged"))
      tb_error($sformatf("the result checker saw %0d miscorrected decodes, %0d completions flag one",
                         status_check_count(CHECK_MISCORRECTED_RESULT),
                         sb.hits("crc failure flagged")));
    $display("status checks: %0d corrected, %0d corrected single, %0d erased, %0d uncorrectable, %0d host error, %0d pass results (%0d corrected, %0d miscorrected), %0d converged stops",
             status_check_count(CHECK_DECIDED_CORRECTED),
             status_check_count(CHECK_DECIDED_CORRECTED_SINGLE),
             status_check_count(CHECK_DECIDED_ERASED),
             status_check_count(CHECK_DECIDED_UNCORRECTABLE),
             status_check_count(CHECK_DECIDED_HOST_ERROR),
             status_check_count(CHECK_PASS_RESULT),
             status_check_count(CHECK_CORRECTED_RESULT),
             status_check_count(CHECK_MISCORRECTED_RESULT),
             status_check_count(CHECK_CONVERGED_STOP));
  endfunction

  task finish();
    fw.stop_reaper();
    sb.final_check();
    check_load_rule();
    if (slot_releases != 0)
      $display("slots: %0d released after their loads, %0d back on the free list, the latest %0d cycles after its release",
               slot_releases, slot_returns, slot_return_longest);
    check_status_checks();
    sb.report();
    $display("jobs %0d accepted, %0d rejected, %0d completions, %0d flash requests, %0d cycles",
             sb.accepted, sb.rejected, sb.completions, flash.requests, cycle);
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s %0d errors", test_name, error_count);
    $finish;
  endtask
endclass
